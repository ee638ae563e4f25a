// ============================================================================
// ncv_mem_rdeng_formal.sv
// Read engine R entry against the port handshake
// ============================================================================

// The checks take rst_ni as a synchronous input beside the asynchronous
// axi_rst_ni, so the lint rule on mixed resets is off here
/* verilator lint_off SYNCASYNCNET */
module ncv_mem_rdeng_formal
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
  import ncv_mem_pkg::*;
#(
    localparam ncv_cfg_t    Cfg     = NcvCfg,
    localparam int unsigned Rows    = Cfg.load_beats,
    localparam int unsigned RowW    = $clog2(Rows),
    localparam int unsigned ReadIds = Cfg.read_ids
) (
    input logic clk_i,
    input logic rst_ni,
    input logic axi_rst_ni,

    input logic                    req_valid_i,
    input lsu_req_t                req_i,
    input logic                    alloc_valid_i,
    input logic     [    RowW-1:0] alloc_row_i,
    input logic     [         2:0] alloc_count_i,
    input logic                    ar_ready_i,
    input logic                    r_valid_i,
    input logic     [  AxiIdW-1:0] r_id_i,
    input logic     [AxiDataW-1:0] r_data_i,
    input logic     [         1:0] r_resp_i,
    input logic                    r_last_i,
    input logic                    rd_en_i,
    input logic     [    RowW-1:0] rd_row_i,
    input flush_t                  flush_i,
    input logic                    epoch_i
);

  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         req_ready;
  logic                                         ar_valid;
  logic       [           AxiIdW-1:0]           ar_id;
  logic       [           PaddrW-1:0]           ar_addr;
  logic       [                  1:0]           ar_len;
  logic       [             Rows-1:0]           row_pend;
  logic       [             Rows-1:0]           row_fill;
  logic       [             Rows-1:0]           row_err;
  logic                                         deliver_valid;
  logic       [             RowW-1:0]           deliver_row;
  logic                                         deliver_err;
  logic       [                  1:0][BufW-1:0] rd_data;
  ras_event_t                                   bus_event;
  logic       [$clog2(ReadIds+1)-1:0]           quarantined;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         idle;
  logic                                         r_ready;

  ncv_mem_rdeng #(
      .Cfg(Cfg)
  ) u_eng (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axi_rst_ni     (axi_rst_ni),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready),
      .req_i          (req_i),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_row_i    (alloc_row_i),
      .alloc_count_i  (alloc_count_i),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (ar_ready_i),
      .ar_id_o        (ar_id),
      .ar_addr_o      (ar_addr),
      .ar_len_o       (ar_len),
      .r_ready_o      (r_ready),
      .r_valid_i      (r_valid_i),
      .r_id_i         (r_id_i),
      .r_data_i       (r_data_i),
      .r_resp_i       (r_resp_i),
      .r_last_i       (r_last_i),
      .row_pend_o     (row_pend),
      .row_fill_o     (row_fill),
      .row_err_o      (row_err),
      .deliver_valid_o(deliver_valid),
      .deliver_row_o  (deliver_row),
      .deliver_err_o  (deliver_err),
      .rd_en_i        (rd_en_i),
      .rd_row_i       (rd_row_i),
      .rd_data_o      (rd_data),
      .flush_i        (flush_i),
      .epoch_i        (epoch_i),
      .event_o        (bus_event),
      .quarantined_o  (quarantined),
      .idle_o         (idle)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  // The port handshake is taken with RREADY gated by the unit reset, as at
  // the ports of ncv_top. Every other input is free.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_past_q;
  logic axi_rst_past_q;
  logic ar_wait_past_q;
  logic handshake_past_q;
  logic hold_past_q;

  always_ff @(posedge clk_i) begin
    started_q        <= 1'b1;
    rst_past_q       <= rst_ni;
    axi_rst_past_q   <= axi_rst_ni;
    handshake_past_q <= r_valid_i && r_ready && rst_ni;
    hold_past_q      <= u_eng.r_hold && rst_ni;
    ar_wait_past_q   <= ar_valid && !ar_ready_i && rst_ni;
  end

  assume property (@(posedge clk_i) started_q || (!rst_ni && !axi_rst_ni));
  assume property (@(posedge clk_i) axi_rst_ni || !rst_ni);

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // The pool proofs of rd_ids.sby and rd_ids_progress.sby assume the last
  // two: no R beat reaches the pool after the first cycle of a unit reset,
  // nor in a hold after its first cycle.
  logic ready_in_reset;
  logic entry_taken;
  logic none_in_reset;
  logic none_in_hold;
  logic busy_ar_wait;

  assign ready_in_reset = rst_ni || !r_ready;
  assign entry_taken    = !axi_rst_past_q || u_eng.r_valid_q == handshake_past_q;
  assign none_in_reset  = rst_ni || rst_past_q || !u_eng.r_valid_q;
  assign none_in_hold   = !(u_eng.r_hold && hold_past_q) || !u_eng.r_valid_q;

  // An AR left waiting at an edge keeps the engine busy at the next, so a
  // unit reset allowed by the idle flag never withdraws it
  assign busy_ar_wait   = !rst_ni || !ar_wait_past_q || !idle;

`ifdef FORMAL
  assert property (@(posedge clk_i) !started_q || !axi_rst_ni || ready_in_reset);
  assert property (@(posedge clk_i) !started_q || !axi_rst_ni || entry_taken);
  assert property (@(posedge clk_i) !started_q || !axi_rst_ni || none_in_reset);
  assert property (@(posedge clk_i) !started_q || !axi_rst_ni || none_in_hold);
  assert property (@(posedge clk_i) !started_q || !axi_rst_ni || busy_ar_wait);
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */

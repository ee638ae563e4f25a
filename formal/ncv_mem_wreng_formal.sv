// ============================================================================
// ncv_mem_wreng_formal.sv
// Write engine B entry against the port handshake
// ============================================================================

// The checks take rst_ni as a synchronous input beside the asynchronous
// axi_rst_ni, so the lint rule on mixed resets is off here
/* verilator lint_off SYNCASYNCNET */
module ncv_mem_wreng_formal
  import ncv_pkg::*;
  import ncv_mem_pkg::*;
#(
    localparam ncv_cfg_t    Cfg      = NcvCfg,
    localparam int unsigned StSlots  = Cfg.rob_entries,
    localparam int unsigned StBeatW  = $clog2(Cfg.store_beats),
    localparam int unsigned WriteIds = Cfg.write_ids
) (
    input logic clk_i,
    input logic rst_ni,
    input logic axi_rst_ni,

    input logic                                  job_valid_i,
    input st_job_t                               job_i,
    input st_info_t [  StSlots-1:0]              info_i,
    input logic     [MaskSlots-1:0][   Vlen-1:0] mask_i,
    input vl_t      [  StSlots-1:0]              lim_i,
    input logic     [  StSlots-1:0][StBeatW-1:0] data_base_i,
    input logic     [          1:0][   BufW-1:0] data_rd_i,
    input logic                                  aw_ready_i,
    input logic                                  w_ready_i,
    input logic                                  b_valid_i,
    input logic     [   AxiIdW-1:0]              b_id_i,
    input logic     [          1:0]              b_resp_i,
    input logic                                  epoch_i
);

  /* verilator lint_off UNUSEDSIGNAL */
  logic                                job_ready;
  logic       [           StSlots-1:0] w_busy;
  logic       [           StSlots-1:0] b_busy;
  logic                                data_rd_en;
  logic       [           StBeatW-1:0] data_rd_pos;
  logic                                aw_valid;
  logic       [            AxiIdW-1:0] aw_id;
  logic       [            PaddrW-1:0] aw_addr;
  logic       [                   1:0] aw_len;
  logic                                w_valid;
  logic       [          AxiDataW-1:0] w_data;
  logic       [          AxiStrbW-1:0] w_strb;
  logic                                w_last;
  ras_event_t                          buf_event;
  ras_event_t                          bus_event;
  logic       [$clog2(WriteIds+1)-1:0] quarantined;
  logic                                idle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                b_ready;

  ncv_mem_wreng #(
      .Cfg(Cfg)
  ) u_eng (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axi_rst_ni   (axi_rst_ni),
      .job_valid_i  (job_valid_i),
      .job_ready_o  (job_ready),
      .job_i        (job_i),
      .info_i       (info_i),
      .mask_i       (mask_i),
      .lim_i        (lim_i),
      .data_base_i  (data_base_i),
      .w_busy_o     (w_busy),
      .b_busy_o     (b_busy),
      .data_rd_en_o (data_rd_en),
      .data_rd_pos_o(data_rd_pos),
      .data_rd_i    (data_rd_i),
      .aw_valid_o   (aw_valid),
      .aw_ready_i   (aw_ready_i),
      .aw_id_o      (aw_id),
      .aw_addr_o    (aw_addr),
      .aw_len_o     (aw_len),
      .w_valid_o    (w_valid),
      .w_ready_i    (w_ready_i),
      .w_data_o     (w_data),
      .w_strb_o     (w_strb),
      .w_last_o     (w_last),
      .b_ready_o    (b_ready),
      .b_valid_i    (b_valid_i),
      .b_id_i       (b_id_i),
      .b_resp_i     (b_resp_i),
      .epoch_i      (epoch_i),
      .buf_event_o  (buf_event),
      .bus_event_o  (bus_event),
      .quarantined_o(quarantined),
      .idle_o       (idle)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  // The port handshake is taken with BREADY gated by the unit reset, as at
  // the ports of ncv_top. Every other input is free.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_past_q;
  logic axi_rst_past_q;
  logic handshake_past_q;
  logic hold_past_q;

  always_ff @(posedge clk_i) begin
    started_q        <= 1'b1;
    rst_past_q       <= rst_ni;
    axi_rst_past_q   <= axi_rst_ni;
    handshake_past_q <= b_valid_i && b_ready && rst_ni;
    hold_past_q      <= u_eng.b_hold && rst_ni;
  end

  assume property (@(posedge clk_i) started_q || (!rst_ni && !axi_rst_ni));
  assume property (@(posedge clk_i) axi_rst_ni || !rst_ni);

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // The pool proofs of wr_ids.sby and wr_ids_progress.sby assume the last
  // two: no B reaches the pool after the first cycle of a unit reset, nor
  // in the cycle after BREADY was held.
  logic ready_in_reset;
  logic entry_taken;
  logic none_in_reset;
  logic none_after_hold;

  assign ready_in_reset  = rst_ni || !b_ready;
  assign entry_taken     = !axi_rst_past_q || u_eng.b_valid_q == handshake_past_q;
  assign none_in_reset   = rst_ni || rst_past_q || !u_eng.b_valid_q;
  assign none_after_hold = !hold_past_q || !u_eng.b_valid_q;

`ifdef FORMAL
  assert property (@(posedge clk_i) !started_q || !axi_rst_ni || ready_in_reset);
  assert property (@(posedge clk_i) !started_q || !axi_rst_ni || entry_taken);
  assert property (@(posedge clk_i) !started_q || !axi_rst_ni || none_in_reset);
  assert property (@(posedge clk_i) !started_q || !axi_rst_ni || none_after_hold);
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */

// ============================================================================
// ncv_mem_rdeng.sv
// AR issue, R beat capture and load buffer
// ============================================================================

module ncv_mem_rdeng
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
  import ncv_mem_pkg::*;
#(
    parameter  ncv_cfg_t    Cfg     = NcvCfg,
    localparam int unsigned Rows    = Cfg.load_beats,
    localparam int unsigned RowW    = $clog2(Rows),
    localparam int unsigned ReadIds = Cfg.read_ids,
    localparam int unsigned IdW     = $clog2(ReadIds)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic axi_rst_ni,

    // Load request from the channel. Fault fields never reach this engine.
    input  logic     req_valid_i,
    output logic     req_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  lsu_req_t req_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Skip request naming rows of its own load, which are never read
    input logic skip_valid_i,

    // Row allocation by the address unit
    input logic            alloc_valid_i,
    input logic [RowW-1:0] alloc_row_i,
    input logic [     2:0] alloc_count_i,

    // AXI AR and R
    output logic                ar_valid_o,
    input  logic                ar_ready_i,
    output logic [  AxiIdW-1:0] ar_id_o,
    output logic [  PaddrW-1:0] ar_addr_o,
    output logic [         1:0] ar_len_o,
    output logic                r_ready_o,
    input  logic                r_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AxiIdW-1:0] r_id_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [AxiDataW-1:0] r_data_i,
    input  logic [         1:0] r_resp_i,
    input  logic                r_last_i,

    // Row state, and the row an R beat fills in this cycle
    output logic [Rows-1:0] row_pend_o,
    output logic [Rows-1:0] row_fill_o,
    output logic [Rows-1:0] row_err_o,
    output logic [Rows-1:0] row_skip_o,
    output logic            deliver_valid_o,
    output logic [RowW-1:0] deliver_row_o,
    output logic            deliver_err_o,

    // Load buffer read, both banks
    input  logic                      rd_en_i,
    input  logic [RowW-1:0]           rd_row_i,
    output logic [     1:0][BufW-1:0] rd_data_o,

    input flush_t flush_i,
    input logic   epoch_i,

    // Bus events
    output ras_event_t event_o,

    output logic [$clog2(ReadIds+1)-1:0] quarantined_o,
    output logic                         idle_o
);

  // --------------------------------------------------------------------------
  // R entry register
  // --------------------------------------------------------------------------

  // Every R beat is registered before the ID lookup, as the B channel is.
  // The register is emptied in every cycle, so it needs no skid slot. RREADY
  // rises one cycle after reset and falls only while the ID pool holds the
  // channel for an expiry report. The hold is formed from the pool's
  // registers, so RREADY stays a short path from flops.
  logic                r_ready_q;
  logic                r_hold;
  logic                r_valid_q;
  logic [     IdW-1:0] r_id_q;
  logic [AxiDataW-1:0] r_data_q;
  logic [         1:0] r_resp_q;
  logic                r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
    end
  end

  // The valid flag is kept across a unit reset, like the quarantine, so a
  // late response taken in the cycle before the reset still frees its ID.
  always_ff @(posedge clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_valid_i && r_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i && r_ready_o) begin
      r_id_q   <= IdW'(r_id_i);
      r_data_q <= r_data_i;
      r_resp_q <= r_resp_i;
      r_last_q <= r_last_i;
    end
  end

  assign r_ready_o = r_ready_q && !r_hold;

  // The watchdog epoch reaches the read IDs one cycle late, in step with the
  // R beats, so a beat taken from the bus in the cycle its ID expires still
  // frees the ID.
  logic epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
    end else begin
      epoch_q <= epoch_i;
    end
  end

  // --------------------------------------------------------------------------
  // ID pool
  // --------------------------------------------------------------------------

  logic               alloc_ready;
  logic    [ IdW-1:0] alloc_id;
  logic               accept;
  logic               r_fire;
  logic               deliver_valid;
  logic    [RowW-1:0] deliver_row;
  logic               late;
  logic               unexpected;
  logic    [ IdW-1:0] drop_id;
  logic               expire_valid;
  logic    [ IdW-1:0] expire_id;
  logic    [RowW-1:0] expire_row;
  logic               ids_idle;
  logic    [RowW-1:0] expire_next;

  // The expired load is found through its rows
  /* verilator lint_off UNUSEDSIGNAL */
  rob_id_t            expire_rob_id;
  /* verilator lint_on UNUSEDSIGNAL */

  assign r_fire = r_valid_q;

  ncv_mem_rd_ids #(
      .NumIds(ReadIds),
      .RowW  (RowW)
  ) u_ids (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axi_rst_ni     (axi_rst_ni),
      .alloc_valid_i  (accept),
      .alloc_ready_o  (alloc_ready),
      .alloc_id_o     (alloc_id),
      .alloc_row_i    (RowW'(req_i.row)),
      .alloc_rob_id_i (req_i.rob_id),
      .r_valid_i      (r_fire),
      .r_id_i         (r_id_q),
      .r_last_i       (r_last_q),
      .deliver_valid_o(deliver_valid),
      .deliver_row_o  (deliver_row),
      .late_o         (late),
      .unexpected_o   (unexpected),
      .drop_id_o      (drop_id),
      .expire_valid_o (expire_valid),
      .expire_id_o    (expire_id),
      .expire_row_o   (expire_row),
      .expire_next_o  (expire_next),
      .expire_rob_id_o(expire_rob_id),
      .flush_i        (flush_i),
      .epoch_i        (epoch_q),
      .r_hold_o       (r_hold),
      .quarantined_o  (quarantined_o),
      .idle_o         (ids_idle)
  );

  // --------------------------------------------------------------------------
  // AR register
  // --------------------------------------------------------------------------

  // An accepted request drives AR in its own cycle when the register is
  // empty, because the load loop budget has no cycle for a register here.
  // AR is then combinational from the channel register, the load hold and
  // the ID pool. A request the bus does not take waits in the register.
  logic                    ar_valid_q;
  logic [    IdW-1:0]      ar_id_q;
  logic [ PaddrW-1:0]      ar_addr_q;
  logic [        1:0]      ar_len_q;
  logic [ReadIds-1:0][1:0] id_len_q;
  logic                    ar_direct;

  assign req_ready_o = (!ar_valid_q || ar_ready_i) && alloc_ready;
  assign accept      = req_valid_i && req_ready_o;
  assign ar_direct   = !ar_valid_q && req_valid_i && alloc_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (accept && !(ar_direct && ar_ready_i)) begin
      ar_valid_q <= 1'b1;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      ar_id_q            <= alloc_id;
      ar_addr_q          <= req_i.paddr;
      ar_len_q           <= req_i.beats_m1;
      id_len_q[alloc_id] <= req_i.beats_m1;
    end
  end

  assign ar_valid_o = ar_valid_q || ar_direct;
  assign ar_id_o    = AxiIdW'(ar_valid_q ? ar_id_q : alloc_id);
  assign ar_addr_o  = ar_valid_q ? ar_addr_q : req_i.paddr;
  assign ar_len_o   = ar_valid_q ? ar_len_q : req_i.beats_m1;

  // A waiting AR keeps the engine busy even after its ID has expired and
  // been quarantined, because a unit reset would withdraw it
  assign idle_o = ids_idle && !ar_valid_q;

  // --------------------------------------------------------------------------
  // Row state
  // --------------------------------------------------------------------------

  logic [Rows-1:0] pend_q;
  logic [Rows-1:0] fill_q;
  logic [Rows-1:0] err_q;
  logic [Rows-1:0] pend_d;
  logic [Rows-1:0] fill_d;
  logic [Rows-1:0] err_d;
  logic [Rows-1:0] skip_q;
  logic [Rows-1:0] skip_d;
  logic            r_error;

  assign r_error = r_resp_q == AxiRespSlverr || r_resp_q == AxiRespDecerr;

  // A read that expires marks the rows it still owes filled in error, so
  // the read-out faults its lowest active element as a load access fault.
  // Only the rows from its next row to the end of its burst are marked. A
  // row it has delivered may already be back in the ring and pending for a
  // younger load's read. The expiry is registered first, because the pick
  // of the lowest live expiry waits for the flush compare. The ID is
  // quarantined by then and delivers nothing more, and its owed rows stay
  // pending, so the later marking is safe.
  logic            expire_valid_q;
  logic [ IdW-1:0] expire_id_q;
  logic [RowW-1:0] expire_row_q;
  logic [RowW-1:0] expire_next_q;
  logic [     1:0] expire_len_q;
  logic [     2:0] expire_done;
  logic [     3:0] expire_owed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expire_valid_q <= 1'b0;
    end else begin
      expire_valid_q <= expire_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (expire_valid) begin
      expire_id_q   <= expire_id;
      expire_row_q  <= expire_row;
      expire_next_q <= expire_next;
      expire_len_q  <= id_len_q[expire_id];
    end
  end

  // Rows delivered and rows owed, from the registers alone
  assign expire_done = 3'(expire_next_q - expire_row_q);

  always_comb begin
    for (int unsigned i = 0; i < 4; i++) begin
      expire_owed[i] = 4'(i) + 4'(expire_done) <= 4'(expire_len_q);
    end
  end

  always_comb begin
    pend_d = pend_q;
    fill_d = fill_q;
    err_d  = err_q;
    skip_d = skip_q;

    if (alloc_valid_i) begin
      for (int unsigned i = 0; i < 4; i++) begin
        if (3'(i) < alloc_count_i) begin
          pend_d[alloc_row_i+RowW'(i)] = 1'b0;
          fill_d[alloc_row_i+RowW'(i)] = 1'b0;
          err_d[alloc_row_i+RowW'(i)]  = 1'b0;
          skip_d[alloc_row_i+RowW'(i)] = 1'b0;
        end
      end
    end

    if (accept) begin
      for (int unsigned i = 0; i < 4; i++) begin
        if (2'(i) <= req_i.beats_m1) begin
          pend_d[RowW'(req_i.row)+RowW'(i)] = 1'b1;
        end
      end
    end

    if (skip_valid_i) begin
      for (int unsigned i = 0; i < 4; i++) begin
        if (2'(i) <= req_i.beats_m1) begin
          skip_d[RowW'(req_i.row)+RowW'(i)] = 1'b1;
        end
      end
    end

    if (expire_valid_q) begin
      for (int unsigned i = 0; i < 4; i++) begin
        if (expire_owed[i]) begin
          pend_d[expire_next_q+RowW'(i)] = 1'b0;
          fill_d[expire_next_q+RowW'(i)] = 1'b1;
          err_d[expire_next_q+RowW'(i)]  = 1'b1;
        end
      end
    end

    if (deliver_valid) begin
      pend_d[deliver_row] = 1'b0;
      fill_d[deliver_row] = 1'b1;
      err_d[deliver_row]  = r_error;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      fill_q <= '0;
      err_q  <= '0;
      skip_q <= '0;
    end else begin
      pend_q <= pend_d;
      fill_q <= fill_d;
      err_q  <= err_d;
      skip_q <= skip_d;
    end
  end

  // The row state goes out registered. The row of the registered R beat is
  // also sent in the cycle of its lookup, so the read-out can compare it
  // with the row it waits for and select it at once, which keeps the load
  // loop budget. The buffer read returns that beat through the write-through
  // below.
  assign row_pend_o      = pend_q;
  assign row_fill_o      = fill_q;
  assign row_err_o       = err_q;
  assign row_skip_o      = skip_q;
  assign deliver_valid_o = deliver_valid;
  assign deliver_row_o   = deliver_row;
  assign deliver_err_o   = r_error;

  // --------------------------------------------------------------------------
  // Load buffer
  // --------------------------------------------------------------------------

  // Rows alternate between two banks, so the read-out gets the two rows of a
  // destination beat in one cycle.
  logic [BufW-1:0] wr_code;

  for (genvar w = 0; w < WordsBeat; w++) begin : gen_enc
    ncv_secded_enc u_enc (
        .data_i  (r_data_q[64*w+:64]),
        .poison_i(1'b0),
        .code_o  (wr_code[CodeW*w+:CodeW])
    );
  end

  // Write-through for a row read in the cycle it is written
  logic            through_valid_q;
  logic [RowW-1:0] through_row_q;
  logic [BufW-1:0] through_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      through_valid_q <= 1'b0;
    end else begin
      through_valid_q <= deliver_valid && rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (deliver_valid && rd_en_i) begin
      through_row_q  <= deliver_row;
      through_code_q <= wr_code;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    logic            bank_rd;
    logic [RowW-2:0] bank_rd_row;
    logic [RowW-2:0] next_row;
    logic [RowW-2:0] bank_rd_row_q;
    logic [BufW-1:0] ram_data;

    always_comb begin
      bank_rd     = rd_en_i;
      next_row    = rd_row_i[RowW-1:1] + (RowW - 1)'(rd_row_i[0]);
      bank_rd_row = (rd_row_i[0] == 1'(bank)) ? rd_row_i[RowW-1:1] : next_row;
    end

    always_ff @(posedge clk_i) begin
      if (bank_rd) begin
        bank_rd_row_q <= bank_rd_row;
      end
    end

    ncv_ram_1r1w #(
        .Depth(Rows / 2),
        .Width(BufW)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (bank_rd),
        .rd_addr_i(bank_rd_row),
        .rd_data_o(ram_data),
        .wr_en_i  (deliver_valid && deliver_row[0] == 1'(bank)),
        .wr_addr_i(deliver_row[RowW-1:1]),
        .wr_data_i(wr_code)
    );

    assign rd_data_o[bank] = (through_valid_q && through_row_q == {bank_rd_row_q, 1'(bank)})
                             ? through_code_q : ram_data;
  end

  // --------------------------------------------------------------------------
  // Bus events
  // --------------------------------------------------------------------------

  // An expiry is logged ahead of a late or unexpected response in the same
  // cycle, which goes in the second class. The two responses never meet,
  // because a quarantined ID is not free.
  ras_class_e rsp_cls;
  logic       rsp_event;

  assign rsp_cls   = late ? RasLateRsp : RasUnexpRsp;
  assign rsp_event = late || unexpected;

  always_comb begin
    event_o       = '0;
    event_o.valid = expire_valid_q || rsp_event;
    event_o.count = ras_count_t'(1);
    if (expire_valid_q) begin
      event_o.cls          = RasRdTimeout;
      event_o.loc          = RasLocW'(expire_id_q);
      event_o.second_cls   = rsp_cls;
      event_o.second_count = ras_count_t'(rsp_event);
    end else begin
      event_o.cls = rsp_cls;
      event_o.loc = RasLocW'(drop_id);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_o && !ar_ready_i |=>
      ar_valid_o && $stable(
      ar_id_o
  ) && $stable(
      ar_addr_o
  ) && $stable(
      ar_len_o
  ))
  else $error("AR changed while stalled");

  a_idle_no_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_o && !ar_ready_i |=> !idle_o)
  else $error("read engine idle with an AR waiting");

  a_deliver_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deliver_valid |-> pend_q[deliver_row])
  else $error("R beat for row %0d that has no read outstanding", deliver_row);

  a_r_ready_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) && !r_ready_o |-> r_hold)
  else $error("RREADY low outside reset without an expiry hold");

  a_r_entry_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q == $past(
      r_valid_i && r_ready_o
  ))
  else $error("R entry register lost or repeated a beat");

  // A beat reaches the read IDs only from a handshake at the port, so none
  // arrives after the first cycle of a unit reset
  a_r_ready_reset :
  assert property (@(posedge clk_i) disable iff (!axi_rst_ni) !rst_ni |-> !r_ready_o)
  else $error("RREADY high in a unit reset");

  a_r_none_in_reset :
  assert property (@(posedge clk_i) disable iff (!axi_rst_ni) !rst_ni && !$past(
      rst_ni
  ) |-> !r_valid_q)
  else $error("R beat reached the read IDs in a unit reset");

  a_r_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_i && r_ready_o |-> 32'(r_id_i) < ReadIds)
  else $error("RID %0d out of range", r_id_i);

  a_expire_no_deliver :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      expire_valid_q |-> !(deliver_valid
                           && 32'(RowW'(deliver_row - expire_next_q)) + 32'(expire_done)
                              <= 32'(expire_len_q)))
  else $error("R beat delivered into a row an expired read owes");

  // Read ID that last requested each row, kept apart from the ID pool
  logic [Rows-1:0][IdW-1:0] row_owner_q;
  logic [Rows-1:0]          expire_stray;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int unsigned i = 0; i < 4; i++) begin
        if (2'(i) <= req_i.beats_m1) begin
          row_owner_q[RowW'(req_i.row)+RowW'(i)] <= alloc_id;
        end
      end
    end
  end

  // A row set in error other than by its own beat must belong to the
  // expired read, be pending, and lie in the part of its burst not yet
  // delivered
  always_comb begin
    for (int unsigned j = 0; j < Rows; j++) begin
      expire_stray[j] = err_d[j] && !err_q[j] && !(deliver_valid && deliver_row == RowW'(j))
                        && !(expire_valid_q && pend_q[j] && row_owner_q[j] == expire_id_q
                             && RowW'(RowW'(j) - expire_row_q) >= RowW'(expire_done)
                             && RowW'(RowW'(j) - expire_row_q) <= RowW'(expire_len_q));
    end
  end

  a_expire_rows_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expire_stray == '0)
  else $error("expiry marks rows %h outside the read's undelivered part", expire_stray);

  for (genvar i = 0; i < 4; i++) begin : gen_expire_asserts
    a_expire_owed_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        expire_valid_q && expire_owed[i] |-> pend_q[expire_next_q+RowW'(i)])
    else $error("expired read owes row %0d, which has no read pending", expire_next_q + RowW'(i));
  end

  a_skip_rows_unread :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      skip_valid_i && !(alloc_valid_i && alloc_row_i == RowW'(req_i.row)) |->
      !pend_q[RowW'(req_i.row)] && !fill_q[RowW'(req_i.row)])
  else $error("skip request names row %0d, which has a read", req_i.row);

  a_request_rows_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && !(alloc_valid_i && alloc_row_i == RowW'(req_i.row)) |->
      (pend_q[RowW'(req_i.row)] == 1'b0 && fill_q[RowW'(req_i.row)] == 1'b0))
  else $error("load request names a row already in use");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

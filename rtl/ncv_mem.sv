// ============================================================================
// ncv_mem.sv
// AXI4 read and write engines, buffers and watchdog
// ============================================================================

module ncv_mem
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
#(
    parameter ncv_cfg_t Cfg       = NcvCfg,
    parameter type      axi_req_t = ncv_axi_req_t,
    parameter type      axi_rsp_t = ncv_axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic axi_rst_ni,

    // Address unit
    input  logic            lsu_req_valid_i,
    output logic            lsu_req_ready_o,
    input  lsu_xfer_t       lsu_req_i,
    output lsu_rsp_t        lsu_rsp_o,
    input  logic            row_alloc_valid_i,
    input  logic      [2:0] row_alloc_count_i,

    // Store data
    input  logic        store_beat_valid_i,
    output logic        store_beat_ready_o,
    input  store_beat_t store_beat_i,

    // Beats written, from the issue scoreboard
    input logic [NumPhysRegs-1:0] stored0_i,
    input logic [NumPhysRegs-1:0] stored1_i,

    // VRF read port (old destination) and write port (load data)
    output logic        rd_valid_o,
    output vrf_rd_req_t rd_req_o,
    input  logic        rd_gnt_i,
    input  logic        rd_rsp_valid_i,
    input  vrf_rd_rsp_t rd_rsp_i,
    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output vrf_wr_req_t wr_o,

    // Status to the ROB
    output logic    load_status_valid_o,
    output status_t load_status_o,
    output logic    store_status_valid_o,
    output status_t store_status_o,

    // Commit and flush
    input commit_t commit_i,
    input flush_t  flush_i,

    // AXI4 master
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // RAS
    output ras_event_t [NumRasMemPorts-1:0] ras_event_o,
    output logic       [    QuarCountW-1:0] quarantined_o,
    input  logic       [    WdogLimitW-1:0] wdog_limit_i,

    output logic mem_idle_o
);

  import ncv_mem_pkg::*;

  localparam int unsigned Rows = Cfg.load_beats;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned ReadIds = Cfg.read_ids;
  localparam int unsigned WriteIds = Cfg.write_ids;
  localparam int unsigned StSlots = Cfg.rob_entries;
  localparam int unsigned StBeats = Cfg.store_beats;
  localparam int unsigned StBeatW = $clog2(StBeats);

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------

  logic epoch;

  ncv_mem_wdog u_wdog (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wdog_limit_i(wdog_limit_i),
      .epoch_o     (epoch)
  );

  // --------------------------------------------------------------------------
  // Channel
  // --------------------------------------------------------------------------

  rob_id_t xfer_rob;
  logic    xfer_drop;
  logic    ld_hdr_valid;
  logic    ld_hdr_ready;
  logic    st_hdr_valid;
  logic    st_hdr_ready;
  logic    ld_drop;
  logic    ld_req;
  logic    ld_req_ar;
  logic    ld_req_take;
  logic    st_req_valid;
  logic    st_req_ready;
  logic    ar_req_ready;
  logic    load_hold;
  logic    range_live;
  logic    range_live_q;
  logic    hold_checked_q;
  logic    load_wait;
  logic    gather_hold;
  logic    ar_offered;

  // Transfers of flushed instructions are taken and dropped
  assign xfer_rob = lsu_req_i.is_insn ? lsu_req_i.insn.rob_id : lsu_req_i.req.rob_id;
  assign xfer_drop = flush_hits(flush_i, xfer_rob);
  assign ld_drop = flush_hits(flush_i, lsu_req_i.req.rob_id);
  assign ld_req = lsu_req_valid_i && !lsu_req_i.is_insn && !lsu_req_i.req.is_store && !ld_drop;
  assign ld_req_ar = !lsu_req_i.req.skip && !lsu_req_i.req.fault && !lsu_req_i.req.shared;

  assign ld_hdr_valid = lsu_req_valid_i && lsu_req_i.is_insn && !lsu_req_i.insn.is_store && !xfer_drop;
  assign st_hdr_valid = lsu_req_valid_i && lsu_req_i.is_insn && lsu_req_i.insn.is_store && !xfer_drop;
  assign st_req_valid = lsu_req_valid_i && !lsu_req_i.is_insn && lsu_req_i.req.is_store && !xfer_drop;

  always_comb begin
    if (xfer_drop) begin
      lsu_req_ready_o = 1'b1;
    end else if (lsu_req_i.is_insn) begin
      lsu_req_ready_o = lsu_req_i.insn.is_store ? st_hdr_ready : ld_hdr_ready;
    end else if (lsu_req_i.req.is_store) begin
      lsu_req_ready_o = st_req_ready;
    end else begin
      lsu_req_ready_o = !gather_hold && (!ld_req_ar || (ar_req_ready && !load_wait));
    end
  end

  assign ld_req_take = ld_req && lsu_req_ready_o;

  // Load hold check
  // While a store range is live, a load request is compared with the store
  // table in its first cycle and sent in the next on the result, which the
  // store table registers, so the comparison stays off the AR port. Without
  // a flush the waiting transfer stays unchanged, and the table can only
  // release ranges while a load waits on the channel, so the stored result
  // remains safe. The live flag may lag the table by one cycle, because a
  // load header always separates a store request from the next load
  // request.
  assign load_wait   = range_live_q && !(hold_checked_q && !load_hold);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_live_q   <= 1'b0;
      hold_checked_q <= 1'b0;
    end else begin
      range_live_q   <= range_live;
      hold_checked_q <= ld_req && ld_req_ar && !ld_req_take && !flush_i.valid;
    end
  end

  // --------------------------------------------------------------------------
  // Load path
  // --------------------------------------------------------------------------

  logic                                   ar_valid;
  logic [           AxiIdW-1:0]           ar_id;
  logic [           PaddrW-1:0]           ar_addr;
  logic [                  1:0]           ar_len;
  logic                                   r_ready;
  logic [             Rows-1:0]           row_pend;
  logic [             Rows-1:0]           row_fill;
  logic [             Rows-1:0]           row_err;
  logic [             Rows-1:0]           row_skip;
  logic                                   skip_rows;
  logic                                   deliver_valid;
  logic [             RowW-1:0]           deliver_row;
  logic                                   deliver_err;
  logic                                   buf_rd_en;
  logic [             RowW-1:0]           buf_rd_row;
  logic [                  1:0][BufW-1:0] buf_rd_data;
  logic [$clog2(ReadIds+1)-1:0]           rd_quarantined;
  logic                                   rd_idle;

  ncv_mem_rdeng #(
      .Cfg(Cfg)
  ) u_rdeng (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axi_rst_ni     (axi_rst_ni),
      .req_valid_i    (ld_req && ld_req_ar && !load_wait && !gather_hold),
      .req_ready_o    (ar_req_ready),
      .req_i          (lsu_req_i.req),
      .skip_valid_i   (skip_rows),
      .alloc_valid_i  (row_alloc_valid_i),
      .alloc_row_i    (RowW'(lsu_rsp_o.row_tail)),
      .alloc_count_i  (row_alloc_count_i),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (axi_rsp_i.ar_ready),
      .ar_id_o        (ar_id),
      .ar_addr_o      (ar_addr),
      .ar_len_o       (ar_len),
      .r_ready_o      (r_ready),
      .r_valid_i      (axi_rsp_i.r_valid),
      .r_id_i         (axi_rsp_i.r.id),
      .r_data_i       (axi_rsp_i.r.data),
      .r_resp_i       (axi_rsp_i.r.resp),
      .r_last_i       (axi_rsp_i.r.last),
      .row_pend_o     (row_pend),
      .row_fill_o     (row_fill),
      .row_err_o      (row_err),
      .row_skip_o     (row_skip),
      .deliver_valid_o(deliver_valid),
      .deliver_row_o  (deliver_row),
      .deliver_err_o  (deliver_err),
      .rd_en_i        (buf_rd_en),
      .rd_row_i       (buf_rd_row),
      .rd_data_o      (buf_rd_data),
      .flush_i        (flush_i),
      .epoch_i        (epoch),
      .event_o        (ras_event_o[2]),
      .quarantined_o  (rd_quarantined),
      .idle_o         (rd_idle)
  );

  ncv_mem_readout #(
      .Cfg(Cfg)
  ) u_readout (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hdr_valid_i    (ld_hdr_valid),
      .hdr_ready_o    (ld_hdr_ready),
      .hdr_i          (lsu_req_i.insn),
      .req_valid_i    (ld_req_take),
      .req_i          (lsu_req_i.req),
      .req_hold_o     (gather_hold),
      .skip_rows_o    (skip_rows),
      .alloc_valid_i  (row_alloc_valid_i),
      .alloc_count_i  (row_alloc_count_i),
      .lsu_rsp_o      (lsu_rsp_o),
      .row_pend_i     (row_pend),
      .row_fill_i     (row_fill),
      .row_err_i      (row_err),
      .row_skip_i     (row_skip),
      .deliver_valid_i(deliver_valid),
      .deliver_row_i  (deliver_row),
      .deliver_err_i  (deliver_err),
      .buf_rd_en_o    (buf_rd_en),
      .buf_rd_row_o   (buf_rd_row),
      .buf_rd_data_i  (buf_rd_data),
      .stored0_i      (stored0_i),
      .stored1_i      (stored1_i),
      .rd_valid_o     (rd_valid_o),
      .rd_req_o       (rd_req_o),
      .rd_gnt_i       (rd_gnt_i),
      .rd_rsp_valid_i (rd_rsp_valid_i),
      .rd_rsp_i       (rd_rsp_i),
      .wr_valid_o     (wr_valid_o),
      .wr_ready_i     (wr_ready_i),
      .wr_o           (wr_o),
      .status_valid_o (load_status_valid_o),
      .status_o       (load_status_o),
      .flush_i        (flush_i),
      .event_o        (ras_event_o[0])
  );

  // --------------------------------------------------------------------------
  // Store path
  // --------------------------------------------------------------------------

  logic                                           job_valid;
  logic                                           job_ready;
  st_job_t                                        job;
  st_info_t [           StSlots-1:0]              st_info;
  logic     [         MaskSlots-1:0][   Vlen-1:0] st_mask;
  vl_t      [           StSlots-1:0]              st_lim;
  logic     [           StSlots-1:0][StBeatW-1:0] st_data_base;
  logic     [           StSlots-1:0]              w_busy;
  logic     [           StSlots-1:0]              b_busy;
  logic                                           data_rd_en;
  logic     [           StBeatW-1:0]              data_rd_pos;
  logic     [                   1:0][   BufW-1:0] data_rd;
  logic                                           st_idle;
  logic                                           aw_valid;
  logic     [            AxiIdW-1:0]              aw_id;
  logic     [            PaddrW-1:0]              aw_addr;
  logic     [                   1:0]              aw_len;
  logic                                           w_valid;
  logic     [          AxiDataW-1:0]              w_data;
  logic     [          AxiStrbW-1:0]              w_strb;
  logic                                           w_last;
  logic                                           b_ready;
  logic     [$clog2(WriteIds+1)-1:0]              wr_quarantined;
  logic                                           wr_idle;

  ncv_mem_stq #(
      .Cfg(Cfg)
  ) u_stq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hdr_valid_i    (st_hdr_valid),
      .hdr_ready_o    (st_hdr_ready),
      .hdr_i          (lsu_req_i.insn),
      .req_valid_i    (st_req_valid),
      .req_ready_o    (st_req_ready),
      .req_i          (lsu_req_i.req),
      .beat_valid_i   (store_beat_valid_i),
      .beat_ready_o   (store_beat_ready_o),
      .beat_i         (store_beat_i),
      .status_valid_o (store_status_valid_o),
      .status_o       (store_status_o),
      .commit_i       (commit_i),
      .flush_i        (flush_i),
      .load_block_i   (lsu_req_i.req.paddr[PaddrW-1:5]),
      .load_beats_m1_i(lsu_req_i.req.beats_m1),
      .load_hold_o    (load_hold),
      .range_live_o   (range_live),
      .job_valid_o    (job_valid),
      .job_ready_i    (job_ready),
      .job_o          (job),
      .info_o         (st_info),
      .mask_o         (st_mask),
      .lim_o          (st_lim),
      .data_base_o    (st_data_base),
      .w_busy_i       (w_busy),
      .b_busy_i       (b_busy),
      .data_rd_en_i   (data_rd_en),
      .data_rd_pos_i  (data_rd_pos),
      .data_rd_o      (data_rd),
      .idle_o         (st_idle)
  );

  ncv_mem_wreng #(
      .Cfg(Cfg)
  ) u_wreng (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axi_rst_ni   (axi_rst_ni),
      .job_valid_i  (job_valid),
      .job_ready_o  (job_ready),
      .job_i        (job),
      .info_i       (st_info),
      .mask_i       (st_mask),
      .lim_i        (st_lim),
      .data_base_i  (st_data_base),
      .w_busy_o     (w_busy),
      .b_busy_o     (b_busy),
      .data_rd_en_o (data_rd_en),
      .data_rd_pos_o(data_rd_pos),
      .data_rd_i    (data_rd),
      .aw_valid_o   (aw_valid),
      .aw_ready_i   (axi_rsp_i.aw_ready),
      .aw_id_o      (aw_id),
      .aw_addr_o    (aw_addr),
      .aw_len_o     (aw_len),
      .w_valid_o    (w_valid),
      .w_ready_i    (axi_rsp_i.w_ready),
      .w_data_o     (w_data),
      .w_strb_o     (w_strb),
      .w_last_o     (w_last),
      .b_ready_o    (b_ready),
      .b_valid_i    (axi_rsp_i.b_valid),
      .b_id_i       (axi_rsp_i.b.id),
      .b_resp_i     (axi_rsp_i.b.resp),
      .epoch_i      (epoch),
      .buf_event_o  (ras_event_o[1]),
      .bus_event_o  (ras_event_o[3]),
      .quarantined_o(wr_quarantined),
      .idle_o       (wr_idle)
  );

  // --------------------------------------------------------------------------
  // AXI
  // --------------------------------------------------------------------------

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.ar.id    = ar_id;
    axi_req_o.ar.addr  = ar_addr;
    axi_req_o.ar.len   = 8'(ar_len);
    axi_req_o.ar.size  = 3'd5;
    axi_req_o.ar.burst = AxiBurstIncr;
    axi_req_o.r_ready  = r_ready;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.aw.id    = aw_id;
    axi_req_o.aw.addr  = aw_addr;
    axi_req_o.aw.len   = 8'(aw_len);
    axi_req_o.aw.size  = 3'd5;
    axi_req_o.aw.burst = AxiBurstIncr;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.w.data   = w_data;
    axi_req_o.w.strb   = w_strb;
    axi_req_o.w.last   = w_last;
    axi_req_o.b_ready  = b_ready;
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------

  assign quarantined_o = QuarCountW'(rd_quarantined) + QuarCountW'(wr_quarantined);

  // A read request at the channel can leave as ARVALID in its own cycle,
  // before the read engine registers it, so it keeps memory idle low. The
  // term is taken before the flush compare to keep mem_idle_o near flops.
  assign ar_offered = lsu_req_valid_i && !lsu_req_i.is_insn && !lsu_req_i.req.is_store && ld_req_ar;
  assign mem_idle_o = rd_idle && wr_idle && st_idle && !ar_offered;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // Configuration
  // Every field the unit does not size itself from must keep its default,
  // and the port types keep the default widths, which bounds every size
  // from above. The slot rings wrap at a power of two. A destination beat
  // of 8-bit elements leaves the read-out only once its 32 elements are in,
  // and each can take two load rows, so the row ring keeps 64 rows. A store
  // frees its data beats and drains its address entries only after commit,
  // which waits for its last beat and request, so the data buffer holds a
  // whole register group and the address queue one entry per data byte.
  function automatic ncv_cfg_t sized_as_default(ncv_cfg_t cfg);
    cfg.rob_entries        = NcvCfg.rob_entries;
    cfg.read_ids           = NcvCfg.read_ids;
    cfg.write_ids          = NcvCfg.write_ids;
    cfg.load_beats         = NcvCfg.load_beats;
    cfg.store_beats        = NcvCfg.store_beats;
    cfg.store_addr_entries = NcvCfg.store_addr_entries;
    return cfg;
  endfunction

  function automatic bit power_of_two(int unsigned value);
    return value != 0 && (value & (value - 1)) == 0;
  endfunction

  function automatic bit in_range(int unsigned value, int unsigned low, int unsigned high);
    return value >= low && value <= high;
  endfunction

  localparam int unsigned StBeatsMax = NcvCfg.store_beats;
  localparam bit OthersLegal = sized_as_default(Cfg) == NcvCfg;
  localparam bit SlotsLegal = power_of_two(StSlots) && in_range(StSlots, 2, RobEntries);
  localparam bit IdsLegal = in_range(ReadIds, 2, NumReadIds) && in_range(WriteIds, 2, NumWriteIds);
  localparam bit RowsLegal = power_of_two(Rows) && in_range(Rows, 2 * BeatBytes, LdRows);
  localparam bit DataLegal = power_of_two(StBeats) && in_range(StBeats, MaxGroupBeats, StBeatsMax);
  localparam bit QueueLegal = Cfg.store_addr_entries >= GroupBytes
      && Cfg.store_addr_entries % 128 == 0;

  if (!OthersLegal) begin : gen_cfg_others
    $error("ncv_mem: only the table, buffer and ID sizes may differ from NcvCfg");
  end

  if (!(SlotsLegal && IdsLegal && RowsLegal && DataLegal && QueueLegal)) begin : gen_cfg_sizes
    $error("ncv_mem: table, buffer or ID size out of range");
  end

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_lsu_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_req_valid_i && !lsu_req_ready_o && !flush_i.valid |=> lsu_req_valid_i)
  else $error("address unit withdrew a transfer");

  // The store-data sequencer withdraws a stalled beat when a flush hits its
  // store in the next cycle
  a_store_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_beat_valid_i && !store_beat_ready_o && !flush_i.valid |=>
      store_beat_valid_i || flush_hits(
      flush_i, $past(store_beat_i.rob_id)
  ))
  else $error("store data withdrawn while stalled");

  a_hold_needs_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ld_req && ld_req_ar |=> !load_hold || $past(
      range_live && range_live_q
  ))
  else $error("load held by a store range that the live flag missed");

  a_load_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ld_req && ld_req_ar |->
      3'(lsu_req_i.req.paddr[6:5]) + 3'(lsu_req_i.req.beats_m1) < 3'd4)
  else $error("load burst crosses a 128-byte boundary");

  a_ar_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid |-> 32'(ar_id) < ReadIds)
  else $error("ARID out of range");

  // An AR or AW on the bus is outstanding, so a unit reset allowed by
  // mem_idle_o would withdraw it
  a_idle_no_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid |-> !mem_idle_o)
  else $error("memory idle with an AR waiting");

  a_idle_no_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid |-> !mem_idle_o)
  else $error("memory idle with an AW waiting");

  a_aw_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid |-> 32'(aw_id) < WriteIds)
  else $error("AWID out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

// ============================================================================
// ncv_mem_wreng.sv
// AW issue, W beat forming and B tracking
// ============================================================================

module ncv_mem_wreng
  import ncv_pkg::*;
  import ncv_mem_pkg::*;
#(
    parameter  ncv_cfg_t    Cfg      = NcvCfg,
    localparam int unsigned StSlots  = Cfg.rob_entries,
    localparam int unsigned StSlotW  = $clog2(StSlots),
    localparam int unsigned StBeatW  = $clog2(Cfg.store_beats),
    localparam int unsigned WriteIds = Cfg.write_ids,
    localparam int unsigned IdW      = $clog2(WriteIds)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic axi_rst_ni,

    // Drain jobs
    input  logic    job_valid_i,
    output logic    job_ready_o,
    input  st_job_t job_i,

    // Store records
    input  st_info_t [  StSlots-1:0]              info_i,
    input  logic     [MaskSlots-1:0][   Vlen-1:0] mask_i,
    input  vl_t      [  StSlots-1:0]              lim_i,
    input  logic     [  StSlots-1:0][StBeatW-1:0] data_base_i,
    output logic     [  StSlots-1:0]              w_busy_o,
    output logic     [  StSlots-1:0]              b_busy_o,

    // Data buffer read
    output logic                         data_rd_en_o,
    output logic [StBeatW-1:0]           data_rd_pos_o,
    input  logic [        1:0][BufW-1:0] data_rd_i,

    // AXI AW, W and B
    output logic                aw_valid_o,
    input  logic                aw_ready_i,
    output logic [  AxiIdW-1:0] aw_id_o,
    output logic [  PaddrW-1:0] aw_addr_o,
    output logic [         1:0] aw_len_o,
    output logic                w_valid_o,
    input  logic                w_ready_i,
    output logic [AxiDataW-1:0] w_data_o,
    output logic [AxiStrbW-1:0] w_strb_o,
    output logic                w_last_o,
    output logic                b_ready_o,
    input  logic                b_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AxiIdW-1:0] b_id_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [         1:0] b_resp_i,

    input logic epoch_i,

    output ras_event_t buf_event_o,
    output ras_event_t bus_event_o,

    output logic [$clog2(WriteIds+1)-1:0] quarantined_o,
    output logic                          idle_o
);

  localparam int unsigned RegionW = PaddrW - 7;
  localparam int unsigned WqDepth = 4;

  typedef logic [StSlotW-1:0] slot_t;

  // A W job carries its store's record, limit and data base, which stay
  // fixed from commit until the store's last W beat, so the beat select
  // does not go through the slot mux
  typedef struct packed {
    slot_t              slot;
    logic [1:0]         beats_m1;
    logic [4:0]         vbeat;
    st_walk_t           walk;
    logic               store_last;
    logic [IdW-1:0]     id;
    st_info_t           info;
    vl_t                lim;
    logic [StBeatW-1:0] data_base;
  } w_job_t;

  // ==========================================================================
  // AW
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  st_info_t                 job_info;
  st_info_t                 w_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [      12:0] reg_offset;
  logic signed [      12:0] win_lo;
  logic signed [      12:0] win_hi;
  logic        [     127:0] region_mask;
  logic                     id_ok;
  logic        [   IdW-1:0] id;
  logic                     aw_valid_q;
  logic                     wq_ready;
  logic                     issue;
  logic                     w_done;
  logic        [   IdW-1:0] w_done_id;
  slot_t                    w_done_slot;
  logic                     b_err;
  logic                     late;
  logic                     unexpected;
  logic                     timeout;
  logic        [   IdW-1:0] event_id;
  logic        [PaddrW-1:0] event_addr;
  slot_t                    job_slot_in;

  // Region mask of the drain job, registered with the job below
  assign job_slot_in = slot_t'(job_i.slot);
  assign job_info    = info_i[job_slot_in];
  assign reg_offset  = 13'(signed'({1'b0, job_i.vbeat, 5'd0})) - 13'(job_info.base_offset);
  assign win_lo      = 13'(job_info.vstart) << job_info.eew;
  assign win_hi      = 13'(lim_i[job_slot_in]) << job_info.eew;
  // An indexed piece is marked with the bytes of its segment in the block,
  // so pieces at one address chain on one ID. Other walked bursts are marked
  // with their whole beats, which only makes the overlap check more
  // cautious.
  logic signed [7:0] piece_end;
  byte_mask_t        piece_mask;

  assign piece_end = job_i.walk.start + 8'((8'(job_info.nf) + 8'd1) << job_info.eew);

  always_comb begin
    for (int x = 0; x < BeatBytes; x++) begin
      piece_mask[x] = signed'(8'(x)) >= job_i.walk.start && signed'(8'(x)) < piece_end;
    end
    region_mask =
        region_bytes(job_i.block[1:0], 3'(job_i.beats_m1) + 3'd1, reg_offset, win_lo, win_hi);
    if (job_info.walk == StIndexed) begin
      region_mask = 128'(piece_mask) << {job_i.block[1:0], 5'd0};
    end else if (job_info.walk != StUnit) begin
      for (int x = 0; x < 128; x++) begin
        region_mask[x] = 3'(x / BeatBytes) >= 3'(job_i.block[1:0])
                         && 3'(x / BeatBytes) <= 3'(job_i.block[1:0]) + 3'(job_i.beats_m1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Job register
  // --------------------------------------------------------------------------

  // The job is registered with its store's record, limit, data base and
  // region mask, which keeps the slot mux and the mask off the ID pool. The
  // slot of a registered job is reported W busy, because the drain no longer
  // holds it and the tracking has not seen it yet. Without that the store
  // table could free the store's data or slot under the waiting job.
  logic                   job_take;
  logic                   job_valid_q;
  st_job_t                job_q;
  st_info_t               job_info_q;
  vl_t                    job_lim_q;
  logic     [StBeatW-1:0] job_base_q;
  logic     [      127:0] job_mask_q;
  logic     [StSlots-1:0] job_slot;
  logic     [StSlots-1:0] track_w_busy;

  assign job_ready_o = !job_valid_q || issue;
  assign job_take    = job_valid_i && job_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
    end else if (job_ready_o) begin
      job_valid_q <= job_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_take) begin
      job_q      <= job_i;
      job_info_q <= job_info;
      job_lim_q  <= lim_i[job_slot_in];
      job_base_q <= data_base_i[job_slot_in];
      job_mask_q <= region_mask;
    end
  end

  assign job_slot = job_valid_q ? StSlots'(1) << slot_t'(job_q.slot) : '0;
  assign w_busy_o = track_w_busy | job_slot;

  assign issue    = job_valid_q && id_ok && (!aw_valid_q || aw_ready_i) && wq_ready;
  // B response register
  // The pool and the tracking see B one cycle after the bus, which keeps the
  // response port off their update logic. The valid flag is reset with the
  // bus, so a response taken in the cycle before a unit-only reset still
  // frees its quarantined ID. The register takes a response only with the
  // BREADY it drives, which a flop on the unit reset holds low through the
  // reset, because the quarantine keeps counting through it.
  logic           b_ready_q;
  logic           b_hold;
  logic           b_take;
  logic           b_valid_q;
  logic [IdW-1:0] b_id_q;
  logic [    1:0] b_resp_q;
  logic           ids_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
    end
  end

  assign b_ready_o = b_ready_q && !b_hold;
  assign b_take    = b_valid_i && b_ready_o;

  always_ff @(posedge clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= b_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_take) begin
      b_id_q   <= IdW'(b_id_i);
      b_resp_q <= b_resp_i;
    end
  end

  // A waiting AW keeps the engine busy even after its ID has expired and
  // been quarantined, because its W beats may already have been taken and
  // a unit reset would withdraw it
  assign idle_o = ids_idle && !b_valid_q && !job_valid_q && !aw_valid_q;

  ncv_mem_wr_ids #(
      .NumIds   (WriteIds),
      .NumWrites(WriteIds)
  ) u_ids (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axi_rst_ni   (axi_rst_ni),
      .req_valid_i  (job_valid_q),
      .req_region_i (RegionW'(job_q.block >> 2)),
      .req_mask_i   (job_mask_q),
      .req_addr_i   ({job_q.block, 5'd0}),
      .req_ok_o     (id_ok),
      .req_id_o     (id),
      .issue_i      (issue),
      .w_done_i     (w_done),
      .w_done_id_i  (w_done_id),
      .b_valid_i    (b_valid_q),
      .b_id_i       (b_id_q),
      .b_resp_i     (b_resp_q),
      .epoch_i      (epoch_i),
      .b_hold_o     (b_hold),
      .b_err_o      (b_err),
      .late_o       (late),
      .unexpected_o (unexpected),
      .timeout_o    (timeout),
      .event_id_o   (event_id),
      .event_addr_o (event_addr),
      .quarantined_o(quarantined_o),
      .idle_o       (ids_idle)
  );

  logic [   IdW-1:0] aw_id_q;
  logic [PaddrW-1:0] aw_addr_q;
  logic [       1:0] aw_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (issue) begin
      aw_valid_q <= 1'b1;
    end else if (aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      aw_id_q   <= id;
      aw_addr_q <= {job_q.block, 5'd0};
      aw_len_q  <= job_q.beats_m1;
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_id_o    = AxiIdW'(aw_id_q);
  assign aw_addr_o  = aw_addr_q;
  assign aw_len_o   = aw_len_q;

  // ==========================================================================
  // Bursts and responses per store
  // ==========================================================================

  ncv_mem_wr_track #(
      .Cfg(Cfg)
  ) u_track (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_i      (issue),
      .issue_id_i   (id),
      .issue_slot_i (slot_t'(job_q.slot)),
      .w_done_i     (w_done),
      .w_done_slot_i(w_done_slot),
      .b_valid_i    (b_valid_q),
      .b_id_i       (b_id_q),
      .timeout_i    (timeout),
      .timeout_id_i (event_id),
      .w_busy_o     (track_w_busy),
      .b_busy_o     (b_busy_o)
  );

  // ==========================================================================
  // W jobs
  // ==========================================================================

  // The queue count is not needed, its ready is
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(WqDepth+1)-1:0] wq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic wq_push;
  logic wq_valid;
  logic wq_pop;
  w_job_t wq_head;

  assign wq_push = issue;

  ncv_fifo #(
      .Depth(WqDepth),
      .T    (w_job_t)
  ) u_wq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(wq_push),
      .push_ready_o(wq_ready),
      .push_data_i(
      '{
          slot: slot_t'(job_q.slot),
          beats_m1: job_q.beats_m1,
          vbeat: job_q.vbeat,
          walk: job_q.walk,
          store_last: job_q.last,
          id: id,
          info: job_info_q,
          lim: job_lim_q,
          data_base: job_base_q
      }
      ),
      .pop_valid_o(wq_valid),
      .pop_ready_i(wq_pop),
      .pop_data_o(wq_head),
      .count_o(wq_count)
  );

  // ==========================================================================
  // W beat select
  // ==========================================================================

  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutPtrW = $clog2(OutDepth);

  logic       [   Vlen-1:0] w_mask;
  logic                     w_walked;
  logic       [        1:0] wj_q;
  logic       [        5:0] d1;
  logic       [        5:0] d0;
  logic       [        5:0] group_beats;
  logic                     need0;
  logic                     need1;
  byte_mask_t               act0;
  byte_mask_t               act1;
  byte_mask_t               strb;
  logic                     f_valid_q;
  logic                     f_push;
  logic       [ OutDepth:0] out_count;
  logic                     out_pop;
  logic                     sel_go;
  logic                     job_end;
  logic                     beat_end;
  logic       [StBeatW-1:0] last_pos_q;
  logic                     last_pos_valid_q;

  assign w_info      = wq_head.info;
  assign w_mask      = mask_i[w_info.mask_ptr[MaskSlotW-1:0]];
  assign w_walked    = w_info.walk != StUnit;
  assign d1          = 6'(wq_head.vbeat) + 6'(wj_q);
  assign d0          = d1 - 6'd1;
  assign group_beats = {1'b0, w_info.nregs, 1'b0};
  assign need1       = !w_walked && d1 < group_beats;
  assign need0       = w_walked || (w_info.base_offset != '0 && d1 != '0 && d0 < group_beats);

  // --------------------------------------------------------------------------
  // Element walk
  // --------------------------------------------------------------------------

  logic signed [        7:0] s_pos;
  logic                      s_active;
  logic        [StBeatW-1:0] s_beat;
  logic        [        4:0] s_src;
  logic                      n_beat;
  logic                      w_end;
  logic                      w_beat_end;

  ncv_mem_wwalk #(
      .Cfg(Cfg)
  ) u_walk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .walk_i     (wq_head.walk),
      .info_i     (w_info),
      .lim_i      (wq_head.lim),
      .beats_m1_i (wq_head.beats_m1),
      .beat_i     (wj_q),
      .mask_i     (w_mask),
      .step_i     (sel_go && w_walked),
      .pos_o      (s_pos),
      .active_o   (s_active),
      .beat_o     (s_beat),
      .src_o      (s_src),
      .next_beat_o(n_beat),
      .beat_end_o (w_beat_end),
      .end_o      (w_end)
  );

  assign job_end  = w_walked ? w_end : wj_q == wq_head.beats_m1;
  assign beat_end = !w_walked || w_beat_end;

  always_comb begin
    act0 = need0 ? beat_active(BeatIdxW'(d0), w_info.eew, vl_t'(w_info.vstart), wq_head.lim,
                               w_info.masked, w_mask) : '0;
    act1 = need1 ? beat_active(BeatIdxW'(d1), w_info.eew, vl_t'(w_info.vstart), wq_head.lim,
                               w_info.masked, w_mask) : '0;
    strb = BeatBytes'({act1, act0} >> (6'(BeatBytes) - 6'(w_info.base_offset)));
  end

  assign sel_go = wq_valid
                  && (out_count - (OutDepth + 1)'(out_pop) + (OutDepth + 1)'(f_push))
                     < (OutDepth + 1)'(OutDepth);
  assign wq_pop = sel_go && job_end;

  assign data_rd_en_o = sel_go && (need0 || need1);
  assign data_rd_pos_o = wq_head.data_base + (w_walked ? s_beat : StBeatW'(d0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wj_q <= '0;
    end else if (sel_go && (!w_walked || n_beat || w_end)) begin
      wj_q <= job_end ? '0 : wj_q + 2'd1;
    end
  end

  // A data beat read by two W beats in a row is counted once for RAS. A
  // walked store counts each data word once, in a map of the words it has
  // read that clears after its last job.
  localparam int unsigned StoreWords = MaxGroupBeats * NumLanes;

  logic                  count0;
  logic [           1:0] s_lane;
  logic [           3:0] lanes;
  logic [StoreWords-1:0] walk_seen_q;
  logic [StoreWords-1:0] walk_word;

  assign s_lane = s_src[4:3];
  assign walk_word = StoreWords'(1) << {s_beat, s_lane};
  assign lanes = w_walked ? 4'(1 << s_lane) : '1;
  assign count0    = w_walked ? !(|(walk_seen_q & walk_word))
                              : need0 && !(last_pos_valid_q && last_pos_q == data_rd_pos_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pos_valid_q <= 1'b0;
      last_pos_q       <= '0;
      walk_seen_q      <= '0;
    end else if (sel_go) begin
      last_pos_valid_q <= need1 && !w_walked;
      last_pos_q       <= data_rd_pos_o + StBeatW'(1);
      if (w_walked) begin
        walk_seen_q <= (job_end && wq_head.store_last) ? '0 : walk_seen_q | walk_word;
      end
    end
  end

  // ==========================================================================
  // W beat forming
  // ==========================================================================

  typedef struct packed {
    slot_t              slot;
    logic [IdW-1:0]     id;
    logic               last;
    logic               beat_end;
    logic [4:0]         base_offset;
    logic               need0;
    logic               need1;
    logic               count0;
    byte_mask_t         strb;
    logic [StBeatW-1:0] pos;
    logic               walked;
    logic               active;
    logic signed [7:0]  elem_pos;
    logic [4:0]         src;
    eew_e               eew;
    logic [3:0]         lanes;
  } f_t;

  f_t f_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_valid_q <= 1'b0;
    end else begin
      f_valid_q <= sel_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_go) begin
      f_q <= '{
          slot: wq_head.slot,
          id: wq_head.id,
          last: job_end,
          beat_end: beat_end,
          base_offset: w_info.base_offset,
          need0: need0,
          need1: need1,
          count0: count0,
          strb: strb,
          pos: data_rd_pos_o,
          walked: w_walked,
          active: s_active,
          elem_pos: s_pos,
          src: s_src,
          eew: w_info.eew,
          lanes: lanes
      };
    end
  end

  logic [1:0][BeatBits-1:0] word_data;
  logic [1:0][NumLanes-1:0] word_ce;
  logic [1:0][NumLanes-1:0] word_ue;
  logic [1:0][NumLanes-1:0] word_new_ue;

  for (genvar r = 0; r < 2; r++) begin : gen_beat
    for (genvar w = 0; w < NumLanes; w++) begin : gen_word
      logic corrected;
      logic uncorrectable;
      logic poison;

      ncv_secded_dec u_dec (
          .code_i         (data_rd_i[r][CodeW*w+:CodeW]),
          .data_o         (word_data[r][64*w+:64]),
          .corrected_o    (corrected),
          .uncorrectable_o(uncorrectable),
          .poison_o       (poison)
      );

      assign word_ce[r][w]     = corrected;
      // Poison was counted where it was found, so RAS sees new errors only
      assign word_ue[r][w]     = uncorrectable || poison;
      assign word_new_ue[r][w] = uncorrectable;
    end
  end

  logic       [2*BeatBytes-1:0] pair_ue;
  beat_t                        w_data;
  byte_mask_t                   w_ue;
  logic                         beat_bad;
  logic       [            5:0] shift;

  // A W beat that takes a byte from a bad word goes out with no strobes
  always_comb begin
    shift = 6'(BeatBytes) - 6'(f_q.base_offset);
    for (int unsigned x = 0; x < 2 * BeatBytes; x++) begin
      pair_ue[x] = (x < BeatBytes) ? (f_q.need0 && word_ue[0][x/8])
                                   : (f_q.need1 && word_ue[1][(x-BeatBytes)/8]);
    end
    w_data   = BeatBits'({word_data[1], word_data[0]} >> {shift, 3'd0});
    w_ue     = BeatBytes'(pair_ue >> shift);
    beat_bad = |(w_ue & f_q.strb);
  end

  // --------------------------------------------------------------------------
  // Walked beat assembly
  // --------------------------------------------------------------------------

  // Each field element places its bytes from its start in the beat, which
  // is negative for the later piece of an element that crosses a block
  beat_t              acc_data_q;
  byte_mask_t         acc_strb_q;
  logic               acc_bad_q;
  beat_t              acc_data;
  byte_mask_t         acc_strb;
  logic               acc_bad;
  logic        [63:0] elem_data;
  logic signed [ 7:0] dest;
  always_comb begin
    acc_data  = acc_data_q;
    acc_strb  = acc_strb_q;
    acc_bad   = acc_bad_q;
    elem_data = 64'(word_data[0] >> {f_q.src, 3'd0});
    for (int j = 0; j < 8; j++) begin
      dest = f_q.elem_pos + 8'(j);
      if (j < (1 << f_q.eew) && dest >= 8'sd0 && dest < 8'sd32 && f_q.active) begin
        acc_data[8*dest[4:0]+:8] = elem_data[8*j+:8];
        acc_strb[dest[4:0]]      = 1'b1;
      end
    end
    if (f_q.active && word_ue[0][f_q.src[4:3]]) begin
      acc_bad = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_strb_q <= '0;
      acc_bad_q  <= 1'b0;
    end else if (f_valid_q && f_q.walked) begin
      acc_strb_q <= f_q.beat_end ? '0 : acc_strb;
      acc_bad_q  <= f_q.beat_end ? 1'b0 : acc_bad;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f_valid_q && f_q.walked) begin
      acc_data_q <= acc_data;
    end
  end

  assign f_push = f_valid_q && f_q.beat_end;

  // ==========================================================================
  // W queue
  // ==========================================================================

  typedef struct packed {
    beat_t          data;
    byte_mask_t     strb;
    logic           last;
    logic [IdW-1:0] id;
    slot_t          slot;
  } w_out_t;

  w_out_t [OutDepth-1:0] out_q;
  logic   [OutDepth-1:0] out_valid_q;
  logic   [  OutDepth:0] out_slot;

  always_comb begin
    out_count = '0;
    for (int i = 0; i < OutDepth; i++) begin
      out_count = out_count + (OutDepth + 1)'(out_valid_q[i]);
    end
    out_slot = out_count - (OutDepth + 1)'(out_pop);
  end

  assign w_valid_o = out_valid_q[0];
  assign w_data_o  = out_q[0].data;
  assign w_strb_o  = out_q[0].strb;
  assign w_last_o  = out_q[0].last;
  assign out_pop   = w_valid_o && w_ready_i;
  assign w_done    = out_pop && out_q[0].last;
  assign w_done_id = out_q[0].id;
  assign w_done_slot = out_q[0].slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      logic [OutDepth-1:0] valid_next;
      valid_next = out_pop ? {1'b0, out_valid_q[OutDepth-1:1]} : out_valid_q;
      if (f_push) begin
        valid_next[out_slot[OutPtrW-1:0]] = 1'b1;
      end
      out_valid_q <= valid_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_pop) begin
      for (int i = 0; i < OutDepth - 1; i++) begin
        out_q[i] <= out_q[i+1];
      end
    end
    if (f_push && f_q.walked) begin
      out_q[out_slot[OutPtrW-1:0]] <= '{
          data: acc_data,
          strb: acc_bad ? '0 : acc_strb,
          last: f_q.last,
          id: f_q.id,
          slot: f_q.slot
      };
    end else if (f_push) begin
      out_q[out_slot[OutPtrW-1:0]] <= '{
          data: w_data,
          strb: beat_bad ? '0 : f_q.strb,
          last: f_q.last,
          id: f_q.id,
          slot: f_q.slot
      };
    end
  end

  // ==========================================================================
  // RAS
  // ==========================================================================

  logic       [NumLanes-1:0] ce0;
  logic       [NumLanes-1:0] ce1;
  logic       [NumLanes-1:0] ue0;
  logic       [NumLanes-1:0] ue1;
  ras_count_t                ce_count;
  ras_count_t                ue_count;
  ras_event_t                buf_event;
  ras_event_t                buf_event_q;

  always_comb begin
    ce0             = (f_valid_q && f_q.need0 && f_q.count0) ? word_ce[0] & f_q.lanes : '0;
    ue0             = (f_valid_q && f_q.need0 && f_q.count0) ? word_new_ue[0] & f_q.lanes : '0;
    ce1             = (f_valid_q && f_q.need1) ? word_ce[1] : '0;
    ue1             = (f_valid_q && f_q.need1) ? word_new_ue[1] : '0;
    ce_count        = ras_count_t'($countones({ce1, ce0}));
    ue_count        = ras_count_t'($countones({ue1, ue0}));

    // Uncorrectable words are logged, corrected ones go in the second class
    buf_event       = '0;
    buf_event.valid = ue_count != '0 || ce_count != '0;
    buf_event.cls   = ue_count != '0 ? RasStbUe : RasStbCe;
    buf_event.count = ue_count != '0 ? ue_count : ce_count;
    if (ue_count != '0) begin
      buf_event.second_cls   = RasStbCe;
      buf_event.second_count = ce_count;
    end
    buf_event.loc = RasLocW'({f_q.pos, 2'd0});
    for (int w = NumLanes - 1; w >= 0; w--) begin
      if ((ue_count != '0) ? ue1[w] : ce1[w]) begin
        buf_event.loc = RasLocW'({f_q.pos + StBeatW'(1), 2'(w)});
      end
    end
    for (int w = NumLanes - 1; w >= 0; w--) begin
      if ((ue_count != '0) ? ue0[w] : ce0[w]) begin
        buf_event.loc = RasLocW'({f_q.pos, 2'(w)});
      end
    end

    // One class at a time, because the pool holds an expiry back behind a
    // B response and a quarantined ID is never busy
    bus_event_o       = '0;
    bus_event_o.valid = b_err || late || unexpected || timeout;
    bus_event_o.cls   = timeout ? RasWrTimeout : b_err ? RasWrErr : late ? RasLateRsp : RasUnexpRsp;
    bus_event_o.count = ras_count_t'(1);
    bus_event_o.loc   = RasLocW'(event_id);
    bus_event_o.addr  = event_addr;
  end

  // The buffer event leaves from a register, one cycle after its W beat is
  // formed, because the check-bit decode and the counts fill the cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_event_q <= '0;
    end else begin
      buf_event_q <= buf_event;
    end
  end

  assign buf_event_o = buf_event_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_id_o
  ) && $stable(
      aw_addr_o
  ) && $stable(
      aw_len_o
  ))
  else $error("AW changed while stalled");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_data_o
  ) && $stable(
      w_strb_o
  ) && $stable(
      w_last_o
  ))
  else $error("W changed while stalled");

  a_w_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f_push |-> out_slot < (OutDepth + 1)'(OutDepth))
  else $error("W queue overflow");

  a_job_record_fixed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_q |-> info_i[slot_t'(job_q.slot)] == job_info_q
      && lim_i[slot_t'(job_q.slot)] == job_lim_q
      && data_base_i[slot_t'(job_q.slot)] == job_base_q)
  else $error("store record changed under a registered job");

  a_b_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_i && b_ready_o |-> 32'(b_id_i) < WriteIds)
  else $error("BID %0d out of range", b_id_i);

  // A B response reaches the pool only from a handshake at the port, which
  // ncv_top gates with the same reset, so none arrives after the first
  // cycle of a unit reset
  a_b_ready_reset :
  assert property (@(posedge clk_i) disable iff (!axi_rst_ni) !rst_ni |-> !b_ready_o)
  else $error("BREADY high in a unit reset");

  a_b_entry_taken :
  assert property (@(posedge clk_i) disable iff (!axi_rst_ni) $past(
      axi_rst_ni
  ) |-> b_valid_q == $past(
      b_valid_i && b_ready_o && rst_ni
  ))
  else $error("B entry register took a response without a handshake");

  a_b_none_in_reset :
  assert property (@(posedge clk_i) disable iff (!axi_rst_ni) !rst_ni && !$past(
      rst_ni
  ) |-> !b_valid_q)
  else $error("B response reached the pool in a unit reset");

  a_job_in_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i |-> 3'(job_i.block[1:0]) + 3'(job_i.beats_m1) < 3'd4)
  else $error("write burst crosses a 128-byte boundary");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

// ============================================================================
// ncv_mem_ldwb.sv
// Load beat merge, write queue, status and buffer errors
// ============================================================================

module ncv_mem_ldwb
  import ncv_pkg::*;
  import ncv_mem_pkg::*;
#(
    parameter  ncv_cfg_t    Cfg  = NcvCfg,
    localparam int unsigned RowW = $clog2(Cfg.load_beats)
) (
    input logic clk_i,
    input logic rst_ni,

    // Beat from the read-out select
    input  logic     go_i,
    input  ld_beat_t beat_i,
    output logic     room_o,

    input logic [1:0][BufW-1:0] buf_rd_data_i,

    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output vrf_wr_req_t wr_o,

    output logic    status_valid_o,
    output status_t status_o,

    input flush_t flush_i,

    output ras_event_t event_o
);

  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutPtrW = $clog2(OutDepth);

  typedef struct packed {
    vrf_wr_req_t         wr;
    logic [BeatIdxW-1:0] k;
    status_t             status;
  } out_t;

  // ==========================================================================
  // Decode and align
  // ==========================================================================

  ld_beat_t              s1_q;
  logic                  s1_valid_q;
  logic     [OutDepth:0] out_count;
  logic                  out_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= go_i;
    end
  end

  // The beat is taken every cycle and used only when valid, so the late
  // select of the read-out never reaches the wide stage register
  always_ff @(posedge clk_i) begin
    s1_q <= beat_i;
  end

  assign room_o = (out_count - (OutDepth + 1)'(out_pop) + (OutDepth + 1)'(s1_valid_q))
                  < (OutDepth + 1)'(OutDepth);

  // SECDED on the two rows
  logic [1:0][    BufW-1:0] code;
  logic [1:0][BeatBits-1:0] word_data;
  logic [1:0][NumLanes-1:0] word_ce;
  logic [1:0][NumLanes-1:0] word_ue;

  assign code[0] = buf_rd_data_i[s1_q.low_bank];
  assign code[1] = buf_rd_data_i[!s1_q.low_bank];

  for (genvar r = 0; r < 2; r++) begin : gen_row
    for (genvar w = 0; w < NumLanes; w++) begin : gen_word
      logic corrected;
      logic uncorrectable;
      logic poison;

      ncv_secded_dec u_dec (
          .code_i         (code[r][CodeW*w+:CodeW]),
          .data_o         (word_data[r][64*w+:64]),
          .corrected_o    (corrected),
          .uncorrectable_o(uncorrectable),
          .poison_o       (poison)
      );

      assign word_ce[r][w] = corrected;
      assign word_ue[r][w] = uncorrectable || poison;
    end
  end

  // Funnel shift by the base offset
  logic       [ 2*BeatBits-1:0] pair_data;
  logic       [2*BeatBytes-1:0] pair_poison;
  beat_t                        load_data;
  byte_mask_t                   load_poison;
  beat_t                        merged;
  lane_mask_t                   lane_poison;
  byte_mask_t                   poison_hit;
  vl_t                          poison_elem;
  logic                         poison_found;

  always_comb begin
    pair_data = {word_data[1], word_data[0]};
    for (int unsigned x = 0; x < 2 * BeatBytes; x++) begin
      pair_poison[x] = (x < BeatBytes) ? (s1_q.fill0 && word_ue[0][x/8])
                                       : (s1_q.fill1 && word_ue[1][(x-BeatBytes)/8]);
    end
    load_data   = BeatBits'(pair_data >> {s1_q.base_offset, 3'd0});
    load_poison = BeatBytes'(pair_poison >> s1_q.base_offset);
    if (s1_q.gathered) begin
      load_data   = s1_q.data;
      load_poison = s1_q.data_poison;
    end

    lane_poison = '0;
    for (int unsigned x = 0; x < BeatBytes; x++) begin
      if (s1_q.sel_load[x]) begin
        merged[8*x+:8] = load_data[8*x+:8];
        lane_poison[x/8] |= load_poison[x];
      end else if (s1_q.sel_ones[x]) begin
        merged[8*x+:8] = 8'hff;
      end else if (s1_q.vd_read) begin
        merged[8*x+:8] = s1_q.old.data[8*x+:8];
        lane_poison[x/8] |= s1_q.old.poison[x/8];
      end else begin
        merged[8*x+:8] = 8'hff;
      end
    end

    poison_hit   = s1_q.sel_load & load_poison;
    poison_found = |poison_hit;
    poison_elem  = '0;
    for (int x = BeatBytes - 1; x >= 0; x--) begin
      if (poison_hit[x]) begin
        poison_elem = byte_elem(s1_q.ek, s1_q.eew, x);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------

  ld_fault_t hw_q;
  ld_fault_t hw_d;
  status_t   s1_status;

  always_comb begin
    // Segment fields leave interleaved, so a later beat can hold a lower
    // poisoned element
    hw_d = s1_q.first ? '0 : hw_q;
    if (poison_found && (!hw_d.valid || poison_elem < hw_d.elem)) begin
      hw_d = '{valid: 1'b1, cause: CauseHwError, elem: poison_elem};
    end

    s1_status        = '0;
    s1_status.rob_id = s1_q.rob_id;
    if (s1_q.fault.valid && s1_q.kind == UnitFaultFirst && s1_q.fault.elem != '0
        && s1_q.fault.cause != CauseHwError) begin
      s1_status.vl_trim = 1'b1;
      s1_status.trim_vl = s1_q.fault.elem;
    end else if (s1_q.fault.valid) begin
      s1_status.exc      = 1'b1;
      s1_status.cause    = s1_q.fault.cause;
      s1_status.exc_elem = elem_idx_t'(s1_q.fault.elem);
    end else if (hw_d.valid) begin
      s1_status.exc      = 1'b1;
      s1_status.cause    = CauseHwError;
      s1_status.exc_elem = elem_idx_t'(hw_d.elem);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hw_q <= '0;
    end else if (s1_valid_q) begin
      hw_q <= hw_d;
    end
  end

  // ==========================================================================
  // Write queue
  // ==========================================================================

  out_t [OutDepth-1:0] out_q;
  logic [OutDepth-1:0] out_valid_q;
  out_t [OutDepth-1:0] out_shift;
  logic [OutDepth-1:0] out_keep;
  logic [  OutDepth:0] out_slot;
  logic                s1_push;
  out_t                s1_out;

  assign s1_push = s1_valid_q && !flush_hits(flush_i, s1_q.rob_id);

  always_comb begin
    s1_out           = '0;
    s1_out.wr.preg   = s1_q.preg;
    s1_out.wr.beat   = s1_q.ek[0];
    s1_out.wr.data   = merged;
    s1_out.wr.poison = lane_poison;
    s1_out.wr.rob_id = s1_q.rob_id;
    s1_out.wr.last   = s1_q.last;
    s1_out.k         = s1_q.k;
    s1_out.status    = s1_status;
  end

  // A beat of a load flushed in this cycle is not offered, so it can never
  // be written after its purge. An empty queue offers the aligned beat in
  // its own cycle, so the R entry register costs the load loop no cycle.
  // The write data then runs from the buffer macro through the decode,
  // shift and merge to the port.
  logic queue_head;
  logic direct_pop;
  logic offer_pop;
  out_t offer;

  assign queue_head = out_valid_q[0];
  assign offer      = queue_head ? out_q[0] : s1_out;
  assign wr_valid_o = queue_head ? !flush_hits(flush_i, out_q[0].wr.rob_id) : s1_push;
  assign wr_o       = offer.wr;
  assign offer_pop  = wr_valid_o && wr_ready_i;
  assign out_pop    = offer_pop && queue_head;
  assign direct_pop = offer_pop && !queue_head;

  // Pop, then drop flushed entries, then push behind the survivors
  always_comb begin
    out_count = '0;
    for (int i = 0; i < OutDepth; i++) begin
      out_count = out_count + (OutDepth + 1)'(out_valid_q[i]);
    end

    out_shift = out_q;
    out_keep  = out_valid_q;
    if (out_pop) begin
      for (int i = 0; i < OutDepth - 1; i++) begin
        out_shift[i] = out_q[i+1];
        out_keep[i]  = out_valid_q[i+1];
      end
      out_keep[OutDepth-1] = 1'b0;
    end

    out_slot = '0;
    for (int i = 0; i < OutDepth; i++) begin
      out_keep[i] = out_keep[i] && !flush_hits(flush_i, out_shift[i].wr.rob_id);
      out_slot    = out_slot + (OutDepth + 1)'(out_keep[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= out_keep;
      if (s1_push && !direct_pop) begin
        out_valid_q[out_slot[OutPtrW-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    out_q <= out_shift;
    if (s1_push && !direct_pop) begin
      out_q[out_slot[OutPtrW-1:0]] <= s1_out;
    end
  end

  // Status goes out the cycle after the last beat is handed to the VRF
  logic    status_valid_q;
  status_t status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_valid_q <= 1'b0;
    end else begin
      status_valid_q <= offer_pop && offer.wr.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (offer_pop && offer.wr.last) begin
      status_q <= offer.status;
    end
  end

  assign status_valid_o = status_valid_q && !flush_hits(flush_i, status_q.rob_id);
  assign status_o       = status_q;

  // ==========================================================================
  // Load buffer errors
  // ==========================================================================

  logic       [NumLanes-1:0] ce_words0;
  logic       [NumLanes-1:0] ce_words1;
  logic       [NumLanes-1:0] ue_words0;
  logic       [NumLanes-1:0] ue_words1;
  ras_count_t                ce_count;
  ras_count_t                ue_count;

  // A row read by two destination beats is counted by the first of them
  always_comb begin
    ce_words0     = (s1_valid_q && s1_q.fill0 && s1_q.count0) ? word_ce[0] : '0;
    ue_words0     = (s1_valid_q && s1_q.fill0 && s1_q.count0) ? word_ue[0] : '0;
    ce_words1     = (s1_valid_q && s1_q.fill1) ? word_ce[1] : '0;
    ue_words1     = (s1_valid_q && s1_q.fill1) ? word_ue[1] : '0;
    ce_count      = ras_count_t'($countones({ce_words1, ce_words0}));
    ue_count      = ras_count_t'($countones({ue_words1, ue_words0}));

    // Uncorrectable words are logged, corrected ones go in the second class
    event_o       = '0;
    event_o.valid = ue_count != '0 || ce_count != '0;
    event_o.cls   = ue_count != '0 ? RasLdbUe : RasLdbCe;
    event_o.count = ue_count != '0 ? ue_count : ce_count;
    if (ue_count != '0) begin
      event_o.second_cls   = RasLdbCe;
      event_o.second_count = ce_count;
    end
    event_o.loc = RasLocW'({s1_q.row0, 2'd0});
    for (int w = NumLanes - 1; w >= 0; w--) begin
      if ((ue_count != '0) ? ue_words1[w] : ce_words1[w]) begin
        event_o.loc = RasLocW'({RowW'(s1_q.row0) + RowW'(1), 2'(w)});
      end
    end
    for (int w = NumLanes - 1; w >= 0; w--) begin
      if ((ue_count != '0) ? ue_words0[w] : ce_words0[w]) begin
        event_o.loc = RasLocW'({s1_q.row0, 2'(w)});
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_direct_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) direct_pop |-> !(|out_valid_q) && s1_push)
  else $error("aligned beat passed a queued beat");

  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_push |-> out_slot < (OutDepth + 1)'(OutDepth))
  else $error("read-out write queue overflow");

  // A stalled beat may be withdrawn only by a flush of its load, in the
  // cycle it stalls or the next
  a_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o && !wr_ready_i && !flush_hits(
      flush_i, wr_o.rob_id
  ) |=> (wr_valid_o && $stable(
      wr_o
  )) || flush_hits(
      flush_i, $past(wr_o.rob_id)
  ))
  else $error("load write changed while stalled");

  // Every destination beat leaves once, in order, ending with last
  logic    [BeatIdxW-1:0] beat_seen_q;
  rob_id_t                beat_rob_q;
  logic                   beat_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_seen_q <= '0;
      beat_open_q <= 1'b0;
      beat_rob_q  <= '0;
    end else begin
      if (beat_open_q && flush_hits(flush_i, beat_rob_q)) begin
        beat_seen_q <= '0;
        beat_open_q <= 1'b0;
      end
      if (offer_pop) begin
        beat_seen_q <= wr_o.last ? '0 : beat_seen_q + BeatIdxW'(1);
        beat_open_q <= !wr_o.last;
        beat_rob_q  <= wr_o.rob_id;
      end
    end
  end

  a_beats_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      offer_pop |-> offer.k == beat_seen_q && (!beat_open_q || wr_o.rob_id == beat_rob_q))
  else $error("load destination beat skipped, repeated or interleaved");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

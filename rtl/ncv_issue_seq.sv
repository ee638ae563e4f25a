// ============================================================================
// ncv_issue_seq.sv
// Pipe sequencer turning instructions into operand beats
// ============================================================================

module ncv_issue_seq
  import ncv_pkg::*;
  import ncv_issue_pkg::*;
#(
    parameter int unsigned Slots       = NcvCfg.sequencer_slots,
    parameter int unsigned StreamDepth = NcvCfg.stream_beats,
    parameter int unsigned MaskDepth   = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Instructions from the queue
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  seq_instr_t in_instr_i,

    input flush_t                   flush_i,
    input preg_vec_t                stored0_i,
    input preg_vec_t                stored1_i,
    input vrf_wb_t   [NumBanks-1:0] wb_i,

    // VRF read ports A, B, C
    output logic        [PortsPerPipe-1:0] rd_valid_o,
    output vrf_rd_req_t [PortsPerPipe-1:0] rd_req_o,
    input  logic        [PortsPerPipe-1:0] rd_gnt_i,
    input  logic        [PortsPerPipe-1:0] rd_rsp_valid_i,
    input  vrf_rd_rsp_t [PortsPerPipe-1:0] rd_rsp_i,

    // Operand beats to the pipe
    output logic       beat_valid_o,
    input  logic       beat_ready_i,
    output opnd_beat_t beat_o
);

  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned Lat = VrfReadLatency;

  typedef logic [SlotW-1:0] slot_t;

  typedef struct packed {
    slot_t      slot;
    beat_t      data;
    lane_mask_t poison;
  } stream_beat_t;

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------

  localparam int unsigned SlotCntW = $clog2(Slots + 1);

  logic       [   Slots-1:0]                 slot_valid_q;
  seq_instr_t [   Slots-1:0]                 slot_q;
  count_t     [   Slots-1:0][NumStreams-1:0] requested_q;
  slot_t      [   Slots-1:0]                 order_q;
  slot_t      [   Slots-1:0]                 order_d;
  logic       [SlotCntW-1:0]                 order_cnt_q;
  logic       [SlotCntW-1:0]                 order_cnt_d;
  logic       [SlotCntW-1:0]                 survivors;
  slot_t                                     cur;
  slot_t                                     load_slot;
  beat_idx_t                                 group_q;

  logic       [   Slots-1:0]                 discard;
  logic       [   Slots-1:0]                 leave;
  logic       [   Slots-1:0]                 stay;
  logic                                      load;
  logic                                      accept;
  logic                                      cur_done;
  logic                                      last_group;
  exec_ctrl_t                                cur_ctrl;
  seq_info_t                                 cur_info;

  // Slots are used in selection order, and order_q[0] is being formed
  assign cur      = order_q[0];
  assign cur_ctrl = slot_q[cur].ctrl;
  assign cur_info = slot_q[cur].info;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot_state
    assign discard[slot] = slot_valid_q[slot] && flush_hits(flush_i, slot_q[slot].ctrl.rob_id);
    assign leave[slot]   = slot_valid_q[slot] &&
                           (discard[slot] || (slot_t'(slot) == cur && accept && last_group));
    assign stay[slot] = slot_valid_q[slot] && !leave[slot];
  end

  // Room is counted without the discards, because the queues hand over
  // nothing in a flush cycle. A returning read counts as present whether or
  // not it is discarded. This keeps the flush off the queue select.
  always_comb begin
    survivors = '0;
    load_slot = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!stay[slot]) load_slot = slot_t'(slot);
      survivors += SlotCntW'(slot_valid_q[slot] && !(slot_t'(slot) == cur && cur_done));
    end
  end

  assign in_ready_o = survivors < SlotCntW'(Slots);
  assign load       = in_valid_i && in_ready_o;

  // Survivors keep their order and a new instruction goes behind them
  always_comb begin
    order_d     = order_q;
    order_cnt_d = '0;
    for (int pos = 0; pos < Slots; pos++) begin
      if (SlotCntW'(pos) < order_cnt_q && !leave[order_q[pos]]) begin
        order_d[order_cnt_d] = order_q[pos];
        order_cnt_d          = order_cnt_d + SlotCntW'(1);
      end
    end
    if (load) begin
      order_d[order_cnt_d] = load_slot;
      order_cnt_d          = order_cnt_d + SlotCntW'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Next beat of each slot
  // --------------------------------------------------------------------------

  // Each slot keeps, per stream, whether beats are left and the register of
  // the next one. Both are formed from registers a cycle ahead, so a read
  // request starts at a flop and not at the slot search.
  logic  [     Slots-1:0][NumStreams-1:0] left_q;
  preg_t [     Slots-1:0][NumStreams-1:0] next_preg_q;
  logic  [     Slots-1:0][NumStreams-1:0] left_step;
  preg_t [     Slots-1:0][NumStreams-1:0] preg_step;
  logic  [     Slots-1:0][NumStreams-1:0] slot_written;
  logic  [NumStreams-1:0]                 left_load;
  preg_t [NumStreams-1:0]                 preg_load;

  // Register of a beat, from the group registers of its stream
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic preg_t stream_preg(seq_instr_t instr, int unsigned st, beat_idx_t beat);
    case (st)
      StreamVs1: return instr.vs1_preg[beat[3:1]];
      StreamVs2: return instr.vs2_preg[beat[3:1]];
      StreamVd:  return instr.vd_old_preg[beat[3:1]];
      default:   return instr.v0_preg;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot_next
    for (genvar st = 0; st < NumStreams; st++) begin : g_stream_next
      count_t after;

      assign after = requested_q[slot][st] + count_t'(1);
      assign left_step[slot][st] = after < slot_q[slot].info.beats[st];
      assign preg_step[slot][st] = stream_preg(slot_q[slot], st, beat_idx_t'(after));

      // The scoreboard is looked up for every slot, beside the slot search
      assign slot_written[slot][st] = beat_written(
          stored0_i, stored1_i, wb_i, next_preg_q[slot][st], requested_q[slot][st][0]
      );
    end
  end

  for (genvar st = 0; st < NumStreams; st++) begin : g_stream_load
    assign left_load[st] = in_instr_i.info.beats[st] != '0;
    assign preg_load[st] = stream_preg(in_instr_i, st, '0);
  end

  // --------------------------------------------------------------------------
  // Stream requests
  // --------------------------------------------------------------------------

  logic         [NumStreams-1:0] req;
  logic         [NumStreams-1:0] gnt;
  slot_t        [NumStreams-1:0] target;
  vrf_rd_req_t  [NumStreams-1:0] addr;
  logic         [NumStreams-1:0] head_valid;
  logic         [NumStreams-1:0] landing;
  stream_beat_t [NumStreams-1:0] head;
  logic         [NumStreams-1:0] pop;
  logic         [NumStreams-1:0] push;
  stream_beat_t [NumStreams-1:0] push_data;

  for (genvar st = 0; st < NumStreams; st++) begin : g_stream
    localparam int unsigned Depth = (st == StreamMask) ? MaskDepth : StreamDepth;
    localparam int unsigned CntW = $clog2(Depth + 1);
    localparam int unsigned SumW = $clog2(Depth + Lat + 1);
    localparam int unsigned Port = (st == StreamMask) ? StreamVd : st;

    logic                     has_target;
    logic                     written;
    logic         [ CntW-1:0] fifo_count;
    logic         [ SumW-1:0] in_flight;
    logic         [  Lat-1:0] flight_valid_q;
    slot_t        [  Lat-1:0] flight_slot_q;
    stream_beat_t [Depth-1:0] entries;
    logic         [Depth-1:0] fifo_discard;

    // Oldest slot with beats left to request
    always_comb begin
      has_target = 1'b0;
      target[st] = cur;
      for (int pos = Slots - 1; pos >= 0; pos--) begin
        if (SlotCntW'(pos) < order_cnt_q && left_q[order_q[pos]][st]) begin
          has_target = 1'b1;
          target[st] = order_q[pos];
        end
      end
    end

    assign addr[st].preg = next_preg_q[target[st]][st];
    assign addr[st].beat = requested_q[target[st]][st][0];
    assign written       = slot_written[target[st]][st];

    // Credit covers the FIFO and every read still in flight
    always_comb begin
      in_flight = '0;
      for (int stage = 0; stage < Lat; stage++) in_flight += SumW'(flight_valid_q[stage]);
    end

    assign req[st] = has_target && written && (SumW'(fifo_count) + in_flight < SumW'(Depth));

    // Reads in flight
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flight_valid_q <= '0;
        flight_slot_q  <= '0;
      end else begin
        flight_valid_q[0] <= gnt[st] && !discard[target[st]];
        flight_slot_q[0]  <= target[st];
        for (int stage = 1; stage < Lat; stage++) begin
          flight_valid_q[stage] <= flight_valid_q[stage-1] && !discard[flight_slot_q[stage-1]];
          flight_slot_q[stage]  <= flight_slot_q[stage-1];
        end
      end
    end

    assign push[st]             = flight_valid_q[Lat-1] && !discard[flight_slot_q[Lat-1]];
    assign landing[st]          = flight_valid_q[Lat-1];
    assign push_data[st].slot   = flight_slot_q[Lat-1];
    assign push_data[st].data   = rd_rsp_i[Port].data;
    assign push_data[st].poison = rd_rsp_i[Port].poison;

    for (genvar entry = 0; entry < Depth; entry++) begin : g_discard
      assign fifo_discard[entry] = discard[entries[entry].slot];
    end

    /* verilator lint_off PINCONNECTEMPTY */
    ncv_issue_fifo #(
        .Depth (Depth),
        .data_t(stream_beat_t)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (push[st]),
        .push_data_i (push_data[st]),
        .pop_i       (pop[st]),
        .head_valid_o(head_valid[st]),
        .head_o      (head[st]),
        .head_idx_o  (),
        .count_o     (fifo_count),
        .entries_o   (entries),
        .discard_i   (fifo_discard)
    );
    /* verilator lint_on PINCONNECTEMPTY */

  end

  // The mask shares port C and goes first, because it is read at most twice
  // per instruction
  assign rd_valid_o[0] = req[StreamVs1];
  assign rd_req_o[0] = addr[StreamVs1];
  assign rd_valid_o[1] = req[StreamVs2];
  assign rd_req_o[1] = addr[StreamVs2];
  assign rd_valid_o[2] = req[StreamMask] || req[StreamVd];
  assign rd_req_o[2] = req[StreamMask] ? addr[StreamMask] : addr[StreamVd];

  assign gnt[StreamVs1] = rd_gnt_i[0] && req[StreamVs1];
  assign gnt[StreamVs2] = rd_gnt_i[1] && req[StreamVs2];
  assign gnt[StreamMask] = rd_gnt_i[2] && req[StreamMask];
  assign gnt[StreamVd] = rd_gnt_i[2] && req[StreamVd] && !req[StreamMask];

  // --------------------------------------------------------------------------
  // Element-group formation
  // --------------------------------------------------------------------------

  logic [  NumStreams-1:0] needed;
  logic [             7:0] mask_offset;
  logic [MaxBeatElems-1:0] mask_elems;
  logic [MaxBeatElems-1:0] mask_bits;

  for (genvar st = 0; st < NumStreams; st++) begin : g_needed
    logic [7:0] reuse_mask;

    // A beat is reused by 2^shift groups and leaves after the last of them.
    // Groups past the end of a stream's own group take zeros.
    assign needed[st] = (count_t'(group_q) >> cur_info.shift[st]) < cur_info.beats[st];
    assign reuse_mask = 8'((9'd1 << cur_info.shift[st]) - 9'd1);
    assign pop[st]    = accept && needed[st] &&
                        (last_group || ({4'd0, group_q} & reuse_mask) == reuse_mask);
  end

  assign last_group = count_t'(group_q) == cur_info.groups - count_t'(1);
  assign beat_valid_o = slot_valid_q[cur] && !discard[cur] && ((head_valid | ~needed) == '1);
  assign cur_done     = slot_valid_q[cur] && beat_ready_i && last_group &&
                        ((head_valid | landing | ~needed) == '1);
  assign accept = beat_valid_o && beat_ready_i;

  // Mask bits of group g start at bit g * E of v0, with E = 32 / widest bytes
  assign mask_offset = 8'({4'd0, group_q} << (3'd5 - 3'(cur_info.widest)));

  always_comb begin
    case (cur_info.widest)
      Ew8:     mask_elems = 32'hffff_ffff;
      Ew16:    mask_elems = 32'h0000_ffff;
      Ew32:    mask_elems = 32'h0000_00ff;
      default: mask_elems = 32'h0000_000f;
    endcase
  end

  assign mask_bits = MaxBeatElems'(head[StreamMask].data >> mask_offset) & mask_elems;

  always_comb begin
    beat_o       = '0;
    beat_o.ctrl  = cur_ctrl;
    beat_o.egrp  = group_q;
    beat_o.first = group_q == '0;
    beat_o.last  = last_group;
    beat_o.mask  = '1;
    if (needed[StreamVs1]) begin
      beat_o.vs1        = head[StreamVs1].data;
      beat_o.vs1_poison = head[StreamVs1].poison;
    end
    if (needed[StreamVs2]) begin
      beat_o.vs2        = head[StreamVs2].data;
      beat_o.vs2_poison = head[StreamVs2].poison;
    end
    if (needed[StreamVd]) begin
      beat_o.vd        = head[StreamVd].data;
      beat_o.vd_poison = head[StreamVd].poison;
    end
    if (needed[StreamMask]) begin
      beat_o.mask        = mask_bits;
      beat_o.mask_poison = head[StreamMask].poison[mask_offset[7:6]];
    end
  end

  // --------------------------------------------------------------------------
  // State update
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      requested_q  <= '0;
      left_q       <= '0;
      next_preg_q  <= '0;
      order_q      <= '0;
      order_cnt_q  <= '0;
      group_q      <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (leave[slot]) slot_valid_q[slot] <= 1'b0;
      end

      for (int slot = 0; slot < Slots; slot++) begin
        for (int st = 0; st < NumStreams; st++) begin
          if (gnt[st] && target[st] == slot_t'(slot)) begin
            requested_q[slot][st] <= requested_q[slot][st] + count_t'(1);
            left_q[slot][st]      <= left_step[slot][st];
            next_preg_q[slot][st] <= preg_step[slot][st];
          end
        end
      end

      if (load) begin
        slot_valid_q[load_slot] <= 1'b1;
        requested_q[load_slot]  <= '0;
        left_q[load_slot]       <= left_load;
        next_preg_q[load_slot]  <= preg_load;
      end

      if (leave[cur]) group_q <= '0;
      else if (accept) group_q <= group_q + beat_idx_t'(1);

      order_q     <= order_d;
      order_cnt_q <= order_cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) slot_q[load_slot] <= in_instr_i;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar port = 0; port < PortsPerPipe; port++) begin : g_port_checks
    assert property (rd_gnt_i[port] |-> rd_valid_o[port])
    else $error("read grant without a request");
  end

  assert property ($countones(slot_valid_q) == order_cnt_q)
  else $error("slot order list and valid slots disagree");

  for (genvar pos = 0; pos < Slots; pos++) begin : g_order_checks
    assert property (SlotCntW'(pos) < order_cnt_q |-> slot_valid_q[order_q[pos]])
    else $error("slot order list names a free slot");
  end

  assert property (load |-> discard == '0)
  else $error("instruction loaded in a flush cycle");

  assert property (load |-> !stay[load_slot])
  else $error("instruction loaded into a slot that stays");

  assert property (beat_valid_o && !beat_ready_i |=> flush_i.valid || beat_valid_o)
  else $error("operand beat withdrawn before acceptance");

  assert property (beat_valid_o && !beat_ready_i |=> flush_i.valid || $stable(beat_o))
  else $error("operand beat changed before acceptance");

  for (genvar st = 0; st < NumStreams; st++) begin : g_stream_checks
    localparam int unsigned Port = (st == StreamMask) ? StreamVd : st;

    assert property (g_stream[st].flight_valid_q[Lat-1] |-> rd_rsp_valid_i[Port])
    else $error("VRF response missing for a granted read");

    assert property (head_valid[st] && needed[st] && slot_valid_q[cur] |-> head[st].slot == cur)
    else $error("stream head belongs to another slot");
  end

  // The next-beat state agrees with the request counts
  for (genvar slot = 0; slot < Slots; slot++) begin : g_next_checks
    for (genvar st = 0; st < NumStreams; st++) begin : g_next_stream
      assert property (slot_valid_q[slot] |->
                       left_q[slot][st] == (requested_q[slot][st] < slot_q[slot].info.beats[st]))
      else $error("beats-left flag disagrees with the request count");

      assert property (slot_valid_q[slot] && left_q[slot][st] |->
                       next_preg_q[slot][st] == stream_preg(
          slot_q[slot], st, beat_idx_t'(requested_q[slot][st])
      ))
      else $error("next register disagrees with the request count");
    end
  end

  // Every beat requested for an instruction is consumed before its slot
  // is freed
  for (genvar st = 0; st < NumStreams; st++) begin : g_count_checks
    assert property (leave[cur] && !discard[cur] |-> requested_q[cur][st] == cur_info.beats[st])
    else $error("slot freed with beats still to read");
  end
`endif

endmodule

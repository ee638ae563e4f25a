// ============================================================================
// ncv_agu_run.sv
// Unit-stride burst walk and burst activity
// ============================================================================

module ncv_agu_run
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
#(
    parameter int unsigned WinBeats = MaxGroup * BeatsPerReg + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Instruction start
    input logic                             start_i,
    input logic      [          VaddrW-1:0] base_i,
    input logic      [$clog2(WinBeats)-1:0] first_beat_i,
    input logic      [                 6:0] row_count_i,
    input logic      [                 2:0] nf_i,
    input eew_e                             start_eew_i,
    input seg_size_t                        size_i,

    // Current instruction
    input logic            busy_i,
    input logic            resume_i,
    input logic            single_i,
    input logic            element_i,
    input logic            segment_i,
    input logic            masked_i,
    input eew_e            eew_i,
    input logic      [4:0] base_offset_i,
    input elem_idx_t       vstart_i,
    input logic            take_i,
    input logic            note_i,

    // Element activity
    input logic [         Vlen-1:0] live_i,
    input logic [         Vlen-1:0] poison_i,
    input logic [Vlen/LaneBits-1:0] word_poison_i,
    input logic [     WinBeats-1:0] beat_live_i,
    input logic [     WinBeats-1:0] beat_poison_i,

    // Next burst
    output logic        [    VaddrW-1:0] vaddr_o,
    output logic        [           2:0] beats_o,
    output logic                         final_o,
    output logic signed [RegOffsetW-1:0] reg_offset_o,
    output logic                         live_o,
    output logic                         poison_o,
    output logic                         range_valid_o,
    output logic                         found_o,
    output elem_idx_t                    low_o,
    output elem_idx_t                    poison_elem_o,
    output logic                         split_o,
    output logic        [           2:0] body_beats_o
);

  localparam int unsigned BurstBeats = 4;
  localparam int unsigned VbeatW = $clog2(WinBeats);
  localparam int unsigned MaskWords = Vlen / LaneBits;
  localparam int unsigned WordW = $clog2(MaskWords);
  localparam int unsigned WordShift = $clog2(LaneBits);
  localparam int unsigned WordBeatShift = WordShift - $clog2(BeatBytes);
  localparam int unsigned WordBeatsW = $bits(seg_size_t) + WordBeatShift;

  // Segment index of a byte offset below 1024 as (offset * SegRecip) >> 16,
  // exact for every segment size of two to eight fields
  typedef logic [16:0] recip_t;

  function automatic recip_t [7:0][3:0] seg_recip_table();
    recip_t [7:0][3:0] table_value;
    for (int fields = 1; fields <= 8; fields++) begin
      for (int eew = 0; eew < 4; eew++) begin
        table_value[fields-1][eew] = recip_t'((65536 + (fields << eew) - 1) / (fields << eew));
      end
    end
    return table_value;
  endfunction

  localparam recip_t [7:0][3:0] SegRecip = seg_recip_table();

  // ==========================================================================
  // Burst walk
  // ==========================================================================

  logic   [    VaddrW-1:0] vaddr_q;
  logic   [    VbeatW-1:0] vbeat_q;
  logic   [           6:0] left_q;
  recip_t                  recip_q;
  logic   [           2:0] room;
  logic   [BurstBeats-1:0] span;
  logic   [BurstBeats-1:0] span_live;
  logic   [BurstBeats-1:0] span_poison;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      recip_q <= SegRecip[nf_i][start_eew_i];
      vaddr_q <= base_i;
      vbeat_q <= first_beat_i;
      left_q  <= row_count_i;
    end else if (resume_i) begin
      // A resumed access adds its first beat in the cycle after intake, which
      // keeps the vstart product off the path from the micro-op input
      vaddr_q <= vaddr_q + VaddrW'({vbeat_q, 5'd0});
    end else if (take_i) begin
      // Every burst but the last ends on a 128-byte boundary
      vaddr_q <= {vaddr_q[VaddrW-1:7] + 1'b1, 7'd0};
      vbeat_q <= vbeat_q + VbeatW'(beats_o);
      left_q  <= left_q - 7'(beats_o);
    end
  end

  assign room = 3'(BurstBeats) - 3'(vaddr_q[6:5]);
  assign beats_o = element_i ? 3'd1 : (7'(room) < left_q) ? room : left_q[2:0];
  assign final_o = (left_q == 7'(beats_o));
  assign vaddr_o = vaddr_q;
  assign span = BurstBeats'((1 << beats_o) - 1);
  assign span_live = BurstBeats'(beat_live_i >> vbeat_q) & span;
  assign span_poison = BurstBeats'(beat_poison_i >> vbeat_q) & span;

  // Strided and indexed requests carry their element piece instead of an
  // offset
  assign reg_offset_o = element_i ? '0 : RegOffsetW'({vbeat_q, 5'd0}) - RegOffsetW'(base_offset_i);

  // ==========================================================================
  // Segment range
  // ==========================================================================

  // The reciprocal products of a burst are taken in the cycle before it is
  // generated, because ahead of the thermometers and the 512-bit reduction
  // they miss the clock. The first burst starts from segment 0, which is
  // exact because no segment below vstart is active. Its upper end is taken
  // once the start address is final, and only a masked access uses it, whose
  // mask read takes longer.
  logic [VbeatW-1:0] next_vbeat;
  logic [       2:0] next_beats;
  logic [       9:0] next_low_byte;
  logic [       9:0] seg_high_byte;
  logic [     VlW:0] next_seg_first;
  logic [     VlW:0] seg_after_calc;
  logic              range_valid_q;
  logic [     VlW:0] seg_first_q;
  logic [     VlW:0] seg_after_q;
  logic [  Vlen-1:0] from_first;
  logic [  Vlen-1:0] from_after;
  logic [  Vlen-1:0] seg_range;
  logic [     VlW:0] first_elem;

  assign next_vbeat = vbeat_q + VbeatW'(beats_o);
  assign next_beats = (left_q - 7'(beats_o) < 7'(BurstBeats)) ? 3'(left_q - 7'(beats_o))
                                                              : 3'(BurstBeats);
  assign next_low_byte = 10'({next_vbeat, 5'd0} - (VbeatW + 5)'(base_offset_i));
  assign seg_high_byte = range_valid_q ? next_low_byte + 10'({next_beats, 5'd0}) - 10'd1
                                       : next_low_byte - 10'd1;
  assign next_seg_first = (VlW + 1)'((27'(next_low_byte) * 27'(recip_q)) >> 16);
  assign seg_after_calc = (VlW + 1)'((27'(seg_high_byte) * 27'(recip_q)) >> 16) + (VlW + 1)'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_valid_q <= 1'b0;
    end else if (start_i) begin
      range_valid_q <= 1'b0;
    end else if (busy_i && !resume_i && !take_i) begin
      range_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      seg_first_q <= '0;
    end else if (take_i) begin
      seg_first_q <= next_seg_first;
    end
    if (take_i || !range_valid_q) begin
      seg_after_q <= seg_after_calc;
    end
  end

  assign range_valid_o = range_valid_q;

  // ==========================================================================
  // Burst activity
  // ==========================================================================

  // Lowest active element at or above the burst's first byte
  always_comb begin
    first_elem = (reg_offset_o < 0) ? '0 : (VlW + 1)'(reg_offset_o >>> eew_i);
    if (segment_i) first_elem = seg_first_q;
  end

  ncv_agu_thermo #(
      .Width (Vlen),
      .ValueW(VlW + 1)
  ) u_from_after (
      .value_i(seg_after_q),
      .ge_o   (from_after)
  );

  assign seg_range = from_first & ~from_after;

  ncv_agu_thermo #(
      .Width (Vlen),
      .ValueW(VlW + 1)
  ) u_from_first (
      .value_i(first_elem),
      .ge_o   (from_first)
  );

  ncv_agu_ffs #(
      .Width(Vlen)
  ) u_ffs (
      .value_i(live_i & from_first),
      .found_o(found_o),
      .index_o(low_o)
  );

  // Unit-stride segments find their active segments by range, because a
  // byte's segment needs a division by the segment size. Every burst of an
  // unmasked access holds an element of the window.
  always_comb begin
    live_o   = !masked_i || (|span_live);
    poison_o = masked_i && (|span_poison);
    if (segment_i && masked_i) begin
      live_o   = |(live_i & seg_range);
      poison_o = |(poison_i & seg_range);
    end
  end

  // ==========================================================================
  // Poisoned mask word
  // ==========================================================================

  // The lowest word at or above the burst's first element that holds an
  // active poisoned element holds the fault. When it is not the word of the
  // lowest active element, that element is clean and the fault is the
  // word's first element. The burst is then sent as a fault note followed
  // by a body of the beats below that element, plus the beat it starts in
  // when the base is not aligned.
  logic [       MaskWords-1:0] words_from_first;
  logic                        poison_word_found;
  logic [           WordW-1:0] poison_word;
  logic [      WordBeatsW-1:0] word_beats_q;
  logic [                 2:0] body_beats_q;
  logic [WordW+WordBeatsW-1:0] word_vbeat;

  always_comb begin
    for (int w = 0; w < MaskWords; w++) begin
      words_from_first[w] = first_elem[VlW:WordShift] <= (VlW + 1 - WordShift)'(w);
    end
  end

  ncv_agu_ffs #(
      .Width(MaskWords)
  ) u_poison_word (
      .value_i(word_poison_i & words_from_first),
      .found_o(poison_word_found),
      .index_o(poison_word)
  );

  assign split_o = poison_word_found && (poison_word != low_o[ElemW-1:WordShift]);
  assign poison_elem_o = {poison_word, WordShift'(0)};
  assign word_vbeat = (WordW + WordBeatsW)'(poison_word) * (WordW + WordBeatsW)'(word_beats_q);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      word_beats_q <= WordBeatsW'(size_i) << WordBeatShift;
    end
    if (note_i) begin
      body_beats_q <= 3'(word_vbeat + (WordW + WordBeatsW)'(base_offset_i != '0)
                         - (WordW + WordBeatsW)'(vbeat_q));
    end
  end

  assign body_beats_o = body_beats_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */

  burst_in_block_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i && !single_i |-> (32'(vaddr_q[6:5]) + 32'(beats_o)) <= BurstBeats);

  // Segment range registers against the products of the generation cycle
  logic [  9:0] check_low_byte;
  logic [  9:0] check_high_byte;
  logic [VlW:0] check_first;
  logic [VlW:0] check_after;

  assign check_low_byte  = (reg_offset_o < 0) ? '0 : 10'(reg_offset_o);
  assign check_high_byte = 10'(reg_offset_o + RegOffsetW'({beats_o, 5'd0}) - RegOffsetW'(1));
  assign check_first     = (VlW + 1)'((27'(check_low_byte) * 27'(recip_q)) >> 16);
  assign check_after     = (VlW + 1)'((27'(check_high_byte) * 27'(recip_q)) >> 16) + (VlW + 1)'(1);

  segment_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i && segment_i && !single_i |-> (seg_first_q == check_first)
                                         || (seg_first_q == '0 && check_first <= (VlW + 1)'(vstart_i)));

  segment_after_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i && segment_i && masked_i && !single_i |-> seg_after_q == check_after);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

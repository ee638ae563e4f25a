// ============================================================================
// ncv_perm_fred.sv
// FP sum, minimum and maximum reductions
// ============================================================================

module ncv_perm_fred
  import ncv_pkg::*;
  import ncv_perm_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    // Instruction, held by the caller from start to done
    input logic                       start_i,
    input perm_op_e                   op_i,
    input eew_e                       sew_i,
    input logic      [           2:0] frm_i,
    input vl_t                        vl_i,
    input logic                       masked_i,
    input logic      [      Vlen-1:0] mask_i,
    input logic      [2*NumLanes-1:0] mask_poison_i,
    input beat_idx_t                  last_beat_i,
    input logic      [          63:0] init_i,

    // Source beats of vs2
    input  logic        src_valid_i,
    output logic        src_ready_o,
    input  vrf_rd_rsp_t src_i,

    output logic           idle_o,
    output logic           done_o,
    output logic    [63:0] result_o,
    output fflags_t        flags_o,
    output logic           poison_o
);

  localparam int unsigned Slots = 4;
  localparam int unsigned Words = 2 * NumLanes;

  // A narrower adder takes each beat operation in passes of Lanes lane words
  localparam int unsigned Passes = NumLanes / Lanes;
  localparam int unsigned PassW = Passes > 1 ? $clog2(Passes) : 1;
  localparam int unsigned ChunkBits = Lanes * LaneBits;
  localparam int unsigned ChunkWords = 2 * Lanes;

  typedef logic [Words-1:0] present_t;

  typedef enum logic [2:0] {
    FredIdle,
    FredAccumulate,
    FredOrdered,
    FredFold,
    FredDrain,
    FredDone
  } fred_state_e;

  // Fold steps in issue order
  typedef enum logic [2:0] {
    FoldPair01,
    FoldPair23,
    FoldSlots,
    FoldLane128,
    FoldLane64,
    FoldLane32,
    FoldFinal
  } fold_step_e;

  fred_state_e state_q;
  fold_step_e  fold_q;

  // --------------------------------------------------------------------------
  // Instruction decode
  // --------------------------------------------------------------------------

  logic        widening;
  logic        ordered;
  logic        fp64;
  fadd_op_e    fadd_op;
  present_t    word0;

  always_comb begin
    widening = op_i inside {PermFwredusum, PermFwredosum};
    ordered  = op_i inside {PermFredosum, PermFwredosum};
    fp64     = widening || (sew_i == Ew64);
    unique case (op_i)
      PermFredmin: fadd_op = FaddMin;
      PermFredmax: fadd_op = FaddMax;
      default:     fadd_op = FaddSum;
    endcase
    word0 = fp64 ? present_t'(2'b11) : present_t'(1'b1);
  end

  // --------------------------------------------------------------------------
  // Active elements of the source beat
  // --------------------------------------------------------------------------

  beat_idx_t             beat_q;
  logic                  half_q;
  logic      [Words-1:0] consumed_q;
  logic      [Words-1:0] active;
  logic      [Words-1:0] mask_poisoned;
  logic                  beat_poison;

  always_comb begin
    beat_poison = 1'b0;
    for (int unsigned position = 0; position < Words; position++) begin
      automatic vl_t elem;
      automatic logic exists = (sew_i != Ew64) || (position < NumLanes);
      automatic logic [1:0] lane = (sew_i == Ew64) ? 2'(position) : 2'(position / 2);
      elem = (sew_i == Ew64) ? vl_t'({beat_q, 2'b00}) + vl_t'(position) :
                               vl_t'({beat_q, 3'b000}) + vl_t'(position);
      active[position] = exists && (elem < vl_i) && (!masked_i || mask_i[elem[ElemW-1:0]]);
      mask_poisoned[position] = exists && masked_i && (elem < vl_i) && mask_poison_i[elem[ElemW-1:6]];
      beat_poison = beat_poison || mask_poisoned[position] || (active[position] && src_i.poison[lane]);
    end
  end

  // --------------------------------------------------------------------------
  // Operand register ahead of the adder
  // --------------------------------------------------------------------------

  logic                          operand_load;
  beat_t                         operand_data;
  present_t                      operand_present;
  logic     [         1:0]       operand_slot;
  logic                          operand_valid_q;
  beat_t                         operand_data_q;
  present_t                      operand_present_q;
  logic     [         1:0]       operand_slot_q;

  // Widening groups: four FP32 elements of one half, converted exactly
  logic     [NumLanes-1:0][63:0] widened;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_widen
    ncv_fpu_widen u_widen (
        .value_i(half_q ? src_i.data[32*(lane+NumLanes)+:32] : src_i.data[32*lane+:32]),
        .value_o(widened[lane])
    );
  end

  // Next active element of the beat for the ordered sums
  logic                     pick_valid;
  logic [$clog2(Words)-1:0] pick;
  logic [        Words-1:0] pick_below;
  logic [             63:0] pick_wide;
  logic [             63:0] pick_value;

  always_comb begin
    automatic logic [Words-1:0] candidates = active & ~consumed_q;
    pick_valid = |candidates;
    pick       = '0;
    for (int slot = Words - 1; slot >= 0; slot--) begin
      if (candidates[slot]) begin
        pick = ($clog2(Words))'(slot);
      end
    end
    for (int unsigned slot = 0; slot < Words; slot++) begin
      pick_below[slot] = (slot <= 32'(pick));
    end
  end

  ncv_fpu_widen u_pick_widen (
      .value_i(src_i.data[32*pick+:32]),
      .value_o(pick_wide)
  );

  always_comb begin
    if (sew_i == Ew64) begin
      pick_value = src_i.data[64*pick[1:0]+:64];
    end else if (widening) begin
      pick_value = pick_wide;
    end else begin
      pick_value = {32'd0, src_i.data[32*pick+:32]};
    end
  end

  always_comb begin
    operand_data    = src_i.data;
    operand_present = active;
    operand_slot    = beat_q[1:0];
    if (ordered) begin
      operand_data    = BeatBits'(pick_value);
      operand_present = word0;
      operand_slot    = '0;
    end else if (widening) begin
      operand_data = widened;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        operand_present[2*lane+:2] = {2{active[lane+(half_q?NumLanes : 0)]}};
      end
      operand_slot = {beat_q[0], half_q};
    end else if (fp64) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        operand_present[2*lane+:2] = {2{active[lane]}};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Partial sums and the adder
  // --------------------------------------------------------------------------

  beat_t    [     Slots-1:0]            partial_q;
  present_t [     Slots-1:0]            partial_present_q;
  logic     [           1:0]            pipe_valid_q;
  logic     [           1:0][      1:0] pipe_slot_q;
  logic                                 in_flight;
  logic                                 issue;
  logic     [           1:0]            issue_slot;
  beat_t                                issue_a;
  present_t                             issue_a_present;
  beat_t                                issue_b;
  present_t                             issue_b_present;
  logic     [ ChunkBits-1:0]            sum;
  logic     [ChunkWords-1:0]            sum_present;
  fflags_t                              sum_flags;

  logic                                 fold_issue;

  // Pass of the beat operation at the adder input, and of each pipe stage
  logic     [     PassW-1:0]            issue_pass;
  logic                                 issue_last;
  logic                                 continuing;
  logic     [           1:0][PassW-1:0] pipe_pass_q;

  assign in_flight  = operand_valid_q || (|pipe_valid_q);
  assign issue_last = issue && (Passes == 1 || issue_pass == PassW'(Passes - 1));
  assign continuing = (issue_pass != '0);

  // The last source group still in the operand register issues first
  assign fold_issue = (state_q == FredFold) && !operand_valid_q && issue_last;

  // Source group, or the fold step when no group waits. Words past the
  // half being folded are dropped, so that their adds raise no flag.
  always_comb begin
    automatic present_t keep = '1;
    automatic int unsigned shift = 0;
    issue           = operand_valid_q;
    issue_slot      = operand_slot_q;
    issue_a         = partial_q[operand_slot_q];
    issue_a_present = partial_present_q[operand_slot_q];
    issue_b         = operand_data_q;
    issue_b_present = operand_present_q;

    if ((state_q == FredFold) && !operand_valid_q) begin
      issue_slot = '0;
      issue_a    = partial_q[0];
      issue_b    = partial_q[1];
      unique case (fold_q)
        FoldPair01: issue = continuing || !in_flight;
        FoldPair23: begin
          issue      = 1'b1;
          issue_slot = 2'd2;
          issue_a    = partial_q[2];
          issue_b    = partial_q[3];
        end
        FoldSlots: begin
          issue   = continuing || !in_flight;
          issue_b = partial_q[2];
        end
        FoldFinal: begin
          issue   = continuing || !in_flight;
          issue_a = BeatBits'(init_i);
          keep    = word0;
        end
        default: begin
          issue = continuing || !in_flight;
          shift = (fold_q == FoldLane128) ? 128 : (fold_q == FoldLane64) ? 64 : 32;
          keep  = present_t'((1 << (shift / 32)) - 1);
        end
      endcase
      issue_a_present = (fold_q == FoldFinal) ? word0 : partial_present_q[issue_slot];
      issue_b_present = partial_present_q[(fold_q == FoldPair23) ? 3 :
                                          (fold_q == FoldPair01) ? 1 :
                                          (fold_q == FoldSlots) ? 2 : 0];
      if (shift != 0) begin
        issue_b         = partial_q[0] >> shift;
        issue_b_present = partial_present_q[0] >> (shift / 32);
      end
      if (fold_q == FoldFinal) begin
        issue_b = partial_q[0];
      end
      issue_a_present = issue_a_present & keep;
      issue_b_present = issue_b_present & keep;
    end
  end

  ncv_perm_fadd_beat #(
      .Lanes(Lanes)
  ) u_adder (
      .clk_i      (clk_i),
      .fp64_i     (fp64),
      .op_i       (fadd_op),
      .rm_i       (frm_i),
      .a_i        (issue_a[32'(issue_pass)*ChunkBits+:ChunkBits]),
      .a_present_i(issue_a_present[32'(issue_pass)*ChunkWords+:ChunkWords]),
      .b_i        (issue_b[32'(issue_pass)*ChunkBits+:ChunkBits]),
      .b_present_i(issue_b_present[32'(issue_pass)*ChunkWords+:ChunkWords]),
      .result_o   (sum),
      .present_o  (sum_present),
      .flags_o    (sum_flags)
  );

  // --------------------------------------------------------------------------
  // Sequencing
  // --------------------------------------------------------------------------

  logic last_beat;
  logic beat_pop;

  assign last_beat = (beat_q == last_beat_i);

  // The operand register takes the next group with the last pass of the one it holds
  always_comb begin
    operand_load = 1'b0;
    beat_pop     = 1'b0;
    unique case (state_q)
      FredAccumulate: begin
        operand_load = src_valid_i && (!operand_valid_q || issue_last);
        beat_pop     = operand_load && (!widening || half_q);
      end
      FredOrdered: begin
        operand_load = src_valid_i && !in_flight && pick_valid;
        beat_pop     = src_valid_i && !in_flight && !pick_valid;
      end
      default: ;
    endcase
  end

  assign src_ready_o = beat_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= FredIdle;
      fold_q            <= FoldPair01;
      beat_q            <= '0;
      half_q            <= 1'b0;
      consumed_q        <= '0;
      operand_valid_q   <= 1'b0;
      operand_data_q    <= '0;
      operand_present_q <= '0;
      operand_slot_q    <= '0;
      partial_q         <= '0;
      partial_present_q <= '0;
      pipe_valid_q      <= '0;
      pipe_slot_q       <= '0;
      flags_o           <= '0;
      poison_o          <= 1'b0;
    end else if (abort_i) begin
      state_q         <= FredIdle;
      operand_valid_q <= 1'b0;
      pipe_valid_q    <= '0;
    end else begin
      // Adder pipeline
      pipe_valid_q <= {pipe_valid_q[0], issue};
      pipe_slot_q  <= {pipe_slot_q[0], issue_slot};
      if (pipe_valid_q[1]) begin
        partial_q[pipe_slot_q[1]][32'(pipe_pass_q[1])*ChunkBits+:ChunkBits] <= sum;
        partial_present_q[pipe_slot_q[1]][32'(pipe_pass_q[1])*ChunkWords+:ChunkWords] <=
            sum_present;
        flags_o <= flags_o | sum_flags;
      end

      operand_valid_q <= operand_load || (operand_valid_q && !issue_last);
      if (operand_load) begin
        operand_data_q    <= operand_data;
        operand_present_q <= operand_present;
        operand_slot_q    <= operand_slot;
      end

      if (operand_load && ordered) begin
        consumed_q <= consumed_q | pick_below;
      end
      if (operand_load && widening && !ordered) begin
        half_q <= !half_q;
      end
      if (beat_pop) begin
        poison_o   <= poison_o || beat_poison;
        consumed_q <= '0;
        beat_q     <= beat_q + 1'b1;
      end

      unique case (state_q)
        FredIdle: begin
          if (start_i) begin
            beat_q            <= '0;
            half_q            <= 1'b0;
            consumed_q        <= '0;
            flags_o           <= '0;
            poison_o          <= 1'b0;
            partial_q         <= '0;
            partial_present_q <= '0;
            fold_q            <= FoldPair01;
            if (ordered) begin
              partial_q[0]         <= BeatBits'(init_i);
              partial_present_q[0] <= word0;
              state_q              <= FredOrdered;
            end else begin
              state_q <= FredAccumulate;
            end
          end
        end

        FredAccumulate: begin
          if (beat_pop && last_beat) begin
            state_q <= FredFold;
          end
        end

        FredOrdered: begin
          if (beat_pop && last_beat) begin
            state_q <= FredDrain;
          end
        end

        FredFold: begin
          if (fold_issue) begin
            unique case (fold_q)
              FoldPair01:  fold_q <= FoldPair23;
              FoldPair23:  fold_q <= FoldSlots;
              FoldSlots:   fold_q <= FoldLane128;
              FoldLane128: fold_q <= FoldLane64;
              FoldLane64:  fold_q <= fp64 ? FoldFinal : FoldLane32;
              FoldLane32:  fold_q <= FoldFinal;
              default:     state_q <= FredDrain;
            endcase
          end
        end

        FredDrain: begin
          if (!in_flight) begin
            state_q <= FredDone;
          end
        end

        FredDone: state_q <= FredIdle;

        default: state_q <= FredIdle;
      endcase
    end
  end

  if (Passes == 1) begin : g_whole
    assign issue_pass  = '0;
    assign pipe_pass_q = '0;
  end else begin : g_passes
    logic [PassW-1:0] pass_q;
    logic [1:0][PassW-1:0] pass_pipe_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pass_q      <= '0;
        pass_pipe_q <= '0;
      end else if (abort_i) begin
        pass_q <= '0;
      end else begin
        pass_pipe_q <= {pass_pipe_q[0], pass_q};
        if (issue) begin
          pass_q <= issue_last ? '0 : pass_q + 1'b1;
        end
      end
    end

    assign issue_pass  = pass_q;
    assign pipe_pass_q = pass_pipe_q;
  end

  assign idle_o   = (state_q == FredIdle);
  assign done_o   = (state_q == FredDone);
  assign result_o = fp64 ? partial_q[0][63:0] : {32'd0, partial_q[0][31:0]};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A slot is read again only after its previous sum is written
  slot_free_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    issue && !((state_q == FredFold) && !operand_valid_q) |->
        !(pipe_valid_q[0] && pipe_slot_q[0] == issue_slot && pipe_pass_q[0] == issue_pass) &&
        !(pipe_valid_q[1] && pipe_slot_q[1] == issue_slot && pipe_pass_q[1] == issue_pass)
  );

  start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == FredIdle);

  fold_pair_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (state_q == FredFold) && (fold_q == FoldPair23) |-> issue && !operand_valid_q
  );

  pass_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) continuing |-> issue);
`endif

endmodule

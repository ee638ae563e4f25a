// ============================================================================
// ncv_fpu_divsqrt.sv
// Iterative lane FP divide and square root
// ============================================================================

// Kept whole through synthesis, like the lane FMA
(* keep_hierarchy *)
module ncv_fpu_divsqrt
  import ncv_pkg::*;
#(
    // Radix-4 steps per iteration cycle, 1 or 2
    parameter int unsigned StepsPerCycle = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Drops the operation in progress and any result not yet taken
    input logic abort_i,

    input  logic           valid_i,
    output logic           ready_o,
    // FpuDiv, FpuRdiv or FpuSqrt
    input  fpu_op_e        op_i,
    input  logic           dual_i,
    input  logic    [ 2:0] rm_i,
    // vs2 elements
    input  logic    [63:0] a_i,
    // vs1 elements, or the scalar in each element
    input  logic    [63:0] b_i,

    output logic             valid_o,
    input  logic             ready_i,
    output logic [63:0]      result_o,
    // Index 0 is the FP64 or the low FP32
    output logic [ 1:0][4:0] flags_o
);

  localparam int unsigned SigW = 53;
  localparam int unsigned RemW = 59;
  localparam int unsigned RootW = 56;
  localparam int unsigned RadW = 56;
  localparam int unsigned MantW = 56;
  localparam int unsigned ExpW = 14;
  localparam int unsigned DoubleDigits = 28;
  localparam int unsigned SingleDigits = 14;
  localparam int unsigned DoubleCycles = DoubleDigits / StepsPerCycle;
  localparam int unsigned SingleCycles = SingleDigits / StepsPerCycle;
  localparam int unsigned CountW = $clog2(DoubleDigits);

  typedef enum logic [2:0] {
    StIdle,
    StPrep,
    StIterate,
    StRound,
    StDone
  } state_e;

  if (!(StepsPerCycle inside {1, 2})) begin : g_bad_steps
    $error("StepsPerCycle must be 1 or 2");
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  state_e                        state_q;
  state_e                        state_d;
  logic                          high_q;
  logic        [CountW-1:0]      count_q;

  logic                          sqrt_q;
  logic                          dual_q;
  logic        [       2:0]      rm_q;
  logic        [      63:0]      a_q;
  logic        [      63:0]      b_q;

  logic                          special_q;
  logic        [      63:0]      special_result_q;
  logic        [       4:0]      special_flags_q;
  logic                          sign_q;
  logic signed [  ExpW-1:0]      exponent_q;
  logic        [  RemW-1:0]      residual_q;
  logic        [ RootW-1:0]      root_q;
  logic        [  RadW-1:0]      radicand_q;
  logic        [  SigW-1:0]      divisor_q;
  logic        [  SigW+1:0]      divisor3_q;

  logic        [      63:0]      result_q;
  logic        [       1:0][4:0] flags_q;

  logic                          accept;
  logic                          last_element;

  assign ready_o      = !abort_i && (state_q == StIdle || (state_q == StDone && ready_i));
  assign accept       = valid_i && ready_o;
  assign last_element = !dual_q || high_q;

  // --------------------------------------------------------------------------
  // Operand setup
  // --------------------------------------------------------------------------

  logic                   prep_special;
  logic        [    63:0] prep_special_result;
  logic        [     4:0] prep_special_flags;
  logic                   prep_sign;
  logic signed [ExpW-1:0] prep_exponent;
  logic        [RemW-1:0] prep_residual;
  logic        [RadW-1:0] prep_radicand;
  logic        [SigW-1:0] prep_divisor;
  logic        [SigW+1:0] prep_divisor3;

  ncv_fpu_divsqrt_prep #(
      .SigW(SigW),
      .RemW(RemW),
      .RadW(RadW),
      .ExpW(ExpW)
  ) u_prep (
      .sqrt_i          (sqrt_q),
      .dual_i          (dual_q),
      .high_i          (high_q),
      .a_i             (a_q),
      .b_i             (b_q),
      .special_o       (prep_special),
      .special_result_o(prep_special_result),
      .special_flags_o (prep_special_flags),
      .sign_o          (prep_sign),
      .exponent_o      (prep_exponent),
      .residual_o      (prep_residual),
      .radicand_o      (prep_radicand),
      .divisor_o       (prep_divisor),
      .divisor3_o      (prep_divisor3)
  );

  // --------------------------------------------------------------------------
  // Recurrence
  // --------------------------------------------------------------------------

  logic [StepsPerCycle:0][ RemW-1:0] chain_residual;
  logic [StepsPerCycle:0][RootW-1:0] chain_root;

  assign chain_residual[0] = residual_q;
  assign chain_root[0]     = root_q;

  for (genvar step = 0; step < StepsPerCycle; step++) begin : g_step
    ncv_fpu_divsqrt_step #(
        .RemW (RemW),
        .RootW(RootW),
        .SigW (SigW)
    ) u_step (
        .sqrt_i    (sqrt_q),
        .residual_i(chain_residual[step]),
        .root_i    (chain_root[step]),
        .radicand_i(radicand_q[RadW-1-4*step-:4]),
        .divisor_i (divisor_q),
        .divisor3_i(divisor3_q),
        .residual_o(chain_residual[step+1]),
        .root_o    (chain_root[step+1])
    );
  end

  // --------------------------------------------------------------------------
  // Rounding
  // --------------------------------------------------------------------------

  // Division leaves the leading one at bit 2n-2 of an n-digit quotient and
  // square root at bit 2n-1, and the rounder wants it at the top.
  logic [MantW-1:0] mant;
  logic [     63:0] round_result;
  logic [      4:0] round_flags;
  logic [     63:0] element_result;
  logic [      4:0] element_flags;

  always_comb begin
    unique case ({
      sqrt_q, dual_q
    })
      2'b00:   mant = {root_q[2*DoubleDigits-2:0], 1'b0};
      2'b01:   mant = {root_q[2*SingleDigits-2:0], (MantW - 2 * SingleDigits + 1)'(0)};
      2'b10:   mant = root_q[2*DoubleDigits-1:0];
      default: mant = {root_q[2*SingleDigits-1:0], (MantW - 2 * SingleDigits)'(0)};
    endcase
  end

  ncv_fpu_divsqrt_round #(
      .MantW(MantW),
      .ExpW (ExpW)
  ) u_round (
      .dual_i    (dual_q),
      .rm_i      (rm_q),
      .sign_i    (sign_q),
      .exponent_i(exponent_q),
      .mant_i    (mant),
      .sticky_i  (residual_q != '0),
      .result_o  (round_result),
      .flags_o   (round_flags)
  );

  assign element_result = special_q ? special_result_q : round_result;
  assign element_flags  = special_q ? special_flags_q : round_flags;

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:    if (accept) state_d = StPrep;
      StPrep:    state_d = prep_special ? StRound : StIterate;
      StIterate: if (count_q == '0) state_d = StRound;
      StRound:   state_d = last_element ? StDone : StPrep;
      StDone: begin
        if (accept) state_d = StPrep;
        else if (ready_i) state_d = StIdle;
      end
      default:   state_d = StIdle;
    endcase
    if (abort_i) state_d = StIdle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      high_q  <= 1'b0;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      if (accept) high_q <= 1'b0;
      else if (state_q == StRound) high_q <= 1'b1;
      if (state_q == StPrep) begin
        count_q <= dual_q ? CountW'(SingleCycles - 1) : CountW'(DoubleCycles - 1);
      end else if (state_q == StIterate) begin
        count_q <= count_q - CountW'(1);
      end
    end
  end

  // Operation, with vfrdiv turned into a plain divide
  always_ff @(posedge clk_i) begin
    if (accept) begin
      sqrt_q <= op_i == FpuSqrt;
      dual_q <= dual_i;
      rm_q   <= rm_i;
      a_q    <= op_i == FpuRdiv ? b_i : a_i;
      b_q    <= op_i == FpuRdiv ? a_i : b_i;
    end
  end

  // Element state
  always_ff @(posedge clk_i) begin
    if (state_q == StPrep) begin
      special_q        <= prep_special;
      special_result_q <= prep_special_result;
      special_flags_q  <= prep_special_flags;
      sign_q           <= prep_sign;
      exponent_q       <= prep_exponent;
      residual_q       <= prep_residual;
      root_q           <= '0;
      radicand_q       <= prep_radicand;
      divisor_q        <= prep_divisor;
      divisor3_q       <= prep_divisor3;
    end else if (state_q == StIterate) begin
      residual_q <= chain_residual[StepsPerCycle];
      root_q     <= chain_root[StepsPerCycle];
      radicand_q <= radicand_q << (4 * StepsPerCycle);
    end
  end

  // Result
  always_ff @(posedge clk_i) begin
    if (state_q == StRound) begin
      if (!dual_q) begin
        result_q <= element_result;
        flags_q  <= {5'b0, element_flags};
      end else if (!high_q) begin
        result_q[31:0] <= element_result[31:0];
        flags_q[0]     <= element_flags;
      end else begin
        result_q[63:32] <= element_result[31:0];
        flags_q[1]      <= element_flags;
      end
    end
  end

  assign valid_o  = state_q == StDone;
  assign result_o = result_q;
  assign flags_o  = flags_q;

  logic unused_result;
  assign unused_result = ^element_result[63:32];

`ifndef SYNTHESIS
  a_supported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> op_i inside {
    FpuDiv, FpuRdiv, FpuSqrt
  });

  a_rm_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> rm_i <= 3'd4);

  // A result is held until taken unless the unit is aborted
  a_hold_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !ready_i && !abort_i |=>
      valid_o && $stable(
      {result_o, flags_o}
  ));

  a_abort_drops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |=> !valid_o);

  a_abort_refuses :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |-> !ready_o);

  a_busy_refuses :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StPrep, StIterate, StRound} |-> !ready_o);

  // The registered residual stays below 2^55, so the step shifts lose nothing
  a_residual_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StIterate |-> residual_q[RemW-1-:4] == '0);

  // Restoring digits keep the leading result bit in place
  a_leading_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StRound && !special_q |-> mant[MantW-1]);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StIterate |-> count_q < CountW'(DoubleCycles));

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({valid_o, ready_o, state_q}));

  a_known_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(
      {result_o, flags_o}
  ));
`endif

endmodule

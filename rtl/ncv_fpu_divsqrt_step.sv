// ============================================================================
// ncv_fpu_divsqrt_step.sv
// One radix-4 restoring divide or square-root step
// ============================================================================

module ncv_fpu_divsqrt_step #(
    parameter int unsigned RemW  = 59,
    parameter int unsigned RootW = 56,
    parameter int unsigned SigW  = 53
) (
    input  logic             sqrt_i,
    input  logic [ RemW-1:0] residual_i,
    input  logic [RootW-1:0] root_i,
    // Next four radicand bits, unused by division
    input  logic [      3:0] radicand_i,
    input  logic [ SigW-1:0] divisor_i,
    input  logic [ SigW+1:0] divisor3_i,
    output logic [ RemW-1:0] residual_o,
    output logic [RootW-1:0] root_o
);

  localparam int unsigned TrialW = RemW + 1;

  typedef logic [TrialW-1:0] trial_t;

  // --------------------------------------------------------------------------
  // Shifted residual and subtrahends
  // --------------------------------------------------------------------------

  // Division keeps the divisor scaled by four, so the digit is the largest
  // k with 4R - 4kD >= 0. Square root subtracts 8Sk + k*k.
  trial_t shifted;
  trial_t take_one;
  trial_t take_two;
  trial_t take_three;

  always_comb begin
    if (sqrt_i) begin
      shifted    = {1'b0, residual_i[RemW-5:0], radicand_i};
      take_one   = (trial_t'(root_i) << 3) | trial_t'(1);
      take_two   = (trial_t'(root_i) << 4) | trial_t'(4);
      take_three = (trial_t'(root_i) << 4) + (trial_t'(root_i) << 3) + trial_t'(9);
    end else begin
      shifted    = {1'b0, residual_i[RemW-3:0], 2'b00};
      take_one   = trial_t'(divisor_i) << 2;
      take_two   = trial_t'(divisor_i) << 3;
      take_three = trial_t'(divisor3_i) << 2;
    end
  end

  // --------------------------------------------------------------------------
  // Trial subtractions and digit
  // --------------------------------------------------------------------------

  trial_t       less_one;
  trial_t       less_two;
  trial_t       less_three;
  logic   [1:0] digit;

  assign less_one   = shifted - take_one;
  assign less_two   = shifted - take_two;
  assign less_three = shifted - take_three;

  always_comb begin
    if (!less_three[TrialW-1]) begin
      digit      = 2'd3;
      residual_o = less_three[RemW-1:0];
    end else if (!less_two[TrialW-1]) begin
      digit      = 2'd2;
      residual_o = less_two[RemW-1:0];
    end else if (!less_one[TrialW-1]) begin
      digit      = 2'd1;
      residual_o = less_one[RemW-1:0];
    end else begin
      digit      = 2'd0;
      residual_o = shifted[RemW-1:0];
    end
  end

  assign root_o = {root_i[RootW-3:0], digit};

  // The top residual bits shifted out are zero by the recurrence bounds
  logic unused_bits;
  assign unused_bits = ^{residual_i[RemW-1-:4], root_i[RootW-1-:2]};

endmodule

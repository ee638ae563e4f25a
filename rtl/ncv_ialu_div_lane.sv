// ============================================================================
// ncv_ialu_div_lane.sv
// Radix-4 iterative divider for one 64-bit lane
// ============================================================================

// Kept whole through synthesis, so that ABC maps each lane on its own
(* keep_hierarchy *)
module ncv_ialu_div_lane
  import ncv_ialu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  div_ctrl_t   ctrl_i,
    input  lane_word_t  dividend_i,
    input  lane_word_t  divisor_i,
    input  lane_flags_t active_i,

    output logic       out_valid_o,
    input  logic       out_ready_i,
    output lane_word_t result_o
);

  localparam int unsigned RemBits = WordBits + 3;

  typedef logic [RemBits-1:0] rem_t;

  typedef enum logic [2:0] {
    DivIdle,
    DivSetup,
    DivTriple,
    DivIterate,
    DivFinish,
    DivDone
  } div_state_e;

  div_state_e        state_q;
  div_state_e        state_d;
  div_ctrl_t         ctrl_q;
  lane_word_t        dividend_q;
  lane_word_t        divisor_q;
  lane_flags_t       pending_q;
  lane_word_t        result_q;
  logic        [2:0] element_q;
  lane_word_t        quotient_q;
  rem_t              partial_q;
  rem_t              divisor_abs_q;
  rem_t              triple_q;
  logic        [4:0] count_q;
  logic              negate_q;
  logic              by_zero_q;

  // --------------------------------------------------------------------------
  // Element selection
  // --------------------------------------------------------------------------

  // The next element is set up in the cycle that finishes the current one
  lane_flags_t       remaining;
  logic        [2:0] next_element;
  logic              last_element;
  logic              setup_now;

  always_comb begin
    remaining = pending_q;
    if (state_q == DivFinish) remaining[element_q] = 1'b0;
    next_element = '0;
    for (int i = WordBytes - 1; i >= 0; i--) begin
      if (remaining[i]) next_element = 3'(i);
    end
    last_element = remaining == '0;
    setup_now    = state_q == DivSetup || (state_q == DivFinish && !last_element);
  end

  // Element k of the word, extended to 64 bits
  function automatic lane_word_t element_of(lane_word_t word, elem_size_e size, logic [2:0] index,
                                            logic is_signed);
    lane_word_t shifted;
    lane_word_t result;
    shifted = word >> ({3'b000, index} << (3 + size));
    unique case (size)
      ELEM_8:  result = {{56{is_signed & shifted[7]}}, shifted[7:0]};
      ELEM_16: result = {{48{is_signed & shifted[15]}}, shifted[15:0]};
      ELEM_32: result = {{32{is_signed & shifted[31]}}, shifted[31:0]};
      default: result = shifted;
    endcase
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Setup
  // --------------------------------------------------------------------------

  lane_word_t setup_dividend;
  lane_word_t setup_divisor;
  logic       dividend_negative;
  logic       divisor_negative;
  lane_word_t dividend_abs;
  lane_word_t divisor_abs;

  assign setup_dividend    = element_of(dividend_q, ctrl_q.size, next_element, ctrl_q.is_signed);
  assign setup_divisor     = element_of(divisor_q, ctrl_q.size, next_element, ctrl_q.is_signed);
  assign dividend_negative = ctrl_q.is_signed & setup_dividend[WordBits-1];
  assign divisor_negative  = ctrl_q.is_signed & setup_divisor[WordBits-1];
  assign dividend_abs      = dividend_negative ? -setup_dividend : setup_dividend;
  assign divisor_abs       = divisor_negative ? -setup_divisor : setup_divisor;

  // --------------------------------------------------------------------------
  // Radix-4 step
  // --------------------------------------------------------------------------

  // Three trial subtractions against d, 2d and 3d run in parallel, and the
  // largest that stays non-negative gives the digit.
  rem_t       shifted_partial;
  rem_t       trial_one;
  rem_t       trial_two;
  rem_t       trial_three;
  logic [1:0] digit;
  rem_t       partial_next;

  assign shifted_partial = {partial_q[RemBits-3:0], quotient_q[WordBits-1-:2]};
  assign trial_one       = shifted_partial - divisor_abs_q;
  assign trial_two       = shifted_partial - {divisor_abs_q[RemBits-2:0], 1'b0};
  assign trial_three     = shifted_partial - triple_q;

  always_comb begin
    if (!trial_three[RemBits-1]) begin
      digit        = 2'd3;
      partial_next = trial_three;
    end else if (!trial_two[RemBits-1]) begin
      digit        = 2'd2;
      partial_next = trial_two;
    end else if (!trial_one[RemBits-1]) begin
      digit        = 2'd1;
      partial_next = trial_one;
    end else begin
      digit        = 2'd0;
      partial_next = shifted_partial;
    end
  end

  // --------------------------------------------------------------------------
  // Finish
  // --------------------------------------------------------------------------

  lane_word_t magnitude;
  lane_word_t signed_value;
  lane_word_t placed_value;
  lane_word_t element_mask;

  always_comb begin
    if (ctrl_q.remainder) magnitude = partial_q[WordBits-1:0];
    else if (by_zero_q) magnitude = '1;
    else magnitude = quotient_q;
    signed_value = negate_q ? -magnitude : magnitude;
    placed_value = signed_value << ({3'b000, element_q} << (3 + ctrl_q.size));
    for (int unsigned i = 0; i < WordBits; i++) begin
      unique case (ctrl_q.size)
        ELEM_8:  element_mask[i] = element_q == 3'(i / 8);
        ELEM_16: element_mask[i] = element_q == 3'(i / 16);
        ELEM_32: element_mask[i] = element_q == 3'(i / 32);
        default: element_mask[i] = element_q == 3'd0;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DivIdle:    if (in_valid_i) state_d = DivSetup;
      DivSetup:   state_d = pending_q == '0 ? DivDone : DivTriple;
      DivTriple:  state_d = DivIterate;
      DivIterate: if (count_q == '0) state_d = DivFinish;
      DivFinish:  state_d = last_element ? DivDone : DivTriple;
      DivDone:    if (out_ready_i) state_d = DivIdle;
      default:    state_d = DivIdle;
    endcase
    if (abort_i) state_d = DivIdle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= DivIdle;
      ctrl_q    <= div_ctrl_t'('0);
      pending_q <= '0;
      element_q <= '0;
      count_q   <= '0;
      negate_q  <= 1'b0;
      by_zero_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == DivIdle && in_valid_i) begin
        ctrl_q    <= ctrl_i;
        pending_q <= active_i & element_slots(ctrl_i.size);
      end
      if (state_q == DivFinish) pending_q[element_q] <= 1'b0;
      if (state_q == DivIterate) count_q <= count_q - 5'd1;
      if (setup_now) begin
        element_q <= next_element;
        count_q <= 5'((4 << ctrl_q.size) - 1);
        // A quotient by zero is all ones whatever the signs
        negate_q  <= ctrl_q.remainder ? dividend_negative :
                     (dividend_negative ^ divisor_negative) && setup_divisor != '0;
        by_zero_q <= setup_divisor == '0;
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (state_q == DivIdle) begin
      dividend_q <= dividend_i;
      divisor_q  <= divisor_i;
      result_q   <= dividend_i;
    end
    if (setup_now) begin
      quotient_q    <= dividend_abs << (WordBits - (8 << ctrl_q.size));
      partial_q     <= '0;
      divisor_abs_q <= rem_t'(divisor_abs);
    end
    if (state_q == DivTriple) triple_q <= divisor_abs_q + {divisor_abs_q[RemBits-2:0], 1'b0};
    if (state_q == DivIterate) begin
      partial_q  <= partial_next;
      quotient_q <= {quotient_q[WordBits-3:0], digit};
    end
    if (state_q == DivFinish) begin
      result_q <= (element_mask & placed_value) | (~element_mask & result_q);
    end
  end

  assign in_ready_o  = state_q == DivIdle;
  assign out_valid_o = state_q == DivDone;
  assign result_o    = result_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The partial remainder stays below the divisor
  property p_partial_below_divisor;
    @(posedge clk_i) disable iff (!rst_ni)
    state_q == DivIterate |-> partial_q < divisor_abs_q || divisor_abs_q == '0;
  endproperty
  assert property (p_partial_below_divisor);

  property p_result_held;
    @(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i && !abort_i |=> out_valid_o && $stable(
        result_o
    );
  endproperty
  assert property (p_result_held);
`endif

endmodule

// ============================================================================
// ncv_ialu_alu_lane.sv
// One 64-bit lane of the integer and fixed-point ALU
// ============================================================================

// Kept whole through synthesis, so that ABC maps each lane on its own
(* keep_hierarchy *)
module ncv_ialu_alu_lane
  import ncv_ialu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Single-cycle ALU
    input  alu_ctrl_t   alu_ctrl_i,
    input  lane_word_t  alu_src2_i,
    input  lane_word_t  alu_src1_i,
    input  lane_flags_t alu_mask_i,
    output lane_word_t  alu_result_o,
    output lane_flags_t alu_mask_o,

    // Two-stage fixed point
    input  logic        fix_enable_i,
    input  fix_ctrl_t   fix_ctrl_i,
    input  lane_word_t  fix_src2_i,
    input  lane_word_t  fix_src1_i,
    output lane_word_t  fix_result_o,
    output lane_flags_t fix_saturate_o
);

  // --------------------------------------------------------------------------
  // Operand extension
  // --------------------------------------------------------------------------

  // Elements of size >> factor, packed at the bottom, extended to size
  function automatic lane_word_t extend(lane_word_t value, elem_size_e size, ext_factor_e factor,
                                        logic is_signed);
    lane_word_t result;
    result = value;
    unique case ({
      size, factor
    })
      {
        ELEM_16, EXT_VF2
      } :
      for (int unsigned k = 0; k < 4; k++) begin
        result[16*k+:16] = {{8{is_signed & value[8*k+7]}}, value[8*k+:8]};
      end
      {
        ELEM_32, EXT_VF2
      } :
      for (int unsigned k = 0; k < 2; k++) begin
        result[32*k+:32] = {{16{is_signed & value[16*k+15]}}, value[16*k+:16]};
      end
      {ELEM_64, EXT_VF2} : result = {{32{is_signed & value[31]}}, value[31:0]};
      {
        ELEM_32, EXT_VF4
      } :
      for (int unsigned k = 0; k < 2; k++) begin
        result[32*k+:32] = {{24{is_signed & value[8*k+7]}}, value[8*k+:8]};
      end
      {ELEM_64, EXT_VF4} : result = {{48{is_signed & value[15]}}, value[15:0]};
      {ELEM_64, EXT_VF8} : result = {{56{is_signed & value[7]}}, value[7:0]};
      default: ;
    endcase
    return result;
  endfunction

  lane_word_t operand_a;
  lane_word_t operand_b;

  assign operand_a = extend(
      alu_src2_i, alu_ctrl_i.size, alu_ctrl_i.src2_ext, alu_ctrl_i.src2_signed
  );
  assign operand_b = extend(
      alu_src1_i, alu_ctrl_i.size, alu_ctrl_i.src1_ext ? EXT_VF2 : EXT_NONE, alu_ctrl_i.src1_signed
  );

  // --------------------------------------------------------------------------
  // Adder
  // --------------------------------------------------------------------------

  lane_flags_t mask_bytes;
  logic        subtract;
  logic        reverse;
  lane_word_t  add_x;
  lane_word_t  add_y;
  lane_flags_t add_carry_in;
  lane_word_t  add_sum;
  lane_flags_t add_carry_out;

  assign mask_bytes = element_to_bytes(alu_mask_i, alu_ctrl_i.size);
  assign reverse    = alu_ctrl_i.op == ALU_RSUB;
  assign subtract   = !(alu_ctrl_i.op inside {ALU_ADD, ALU_ADC, ALU_MADC});

  always_comb begin
    add_x = reverse ? operand_b : operand_a;
    add_y = reverse ? operand_a : operand_b;
    if (subtract) add_y = ~add_y;

    // Borrow-in of vsbc enters as an inverted carry
    if (alu_ctrl_i.use_mask && alu_ctrl_i.op inside {ALU_ADC, ALU_MADC}) begin
      add_carry_in = mask_bytes;
    end else if (alu_ctrl_i.use_mask && alu_ctrl_i.op inside {ALU_SBC, ALU_MSBC}) begin
      add_carry_in = ~mask_bytes;
    end else begin
      add_carry_in = {WordBytes{subtract}};
    end
  end

  ncv_ialu_addsub #(
      .Width(WordBits),
      .Unit (8)
  ) u_adder (
      .a_i    (add_x),
      .b_i    (add_y),
      .size_i (alu_ctrl_i.size),
      .carry_i(add_carry_in),
      .sum_o  (add_sum),
      .carry_o(add_carry_out)
  );

  // --------------------------------------------------------------------------
  // Compare flags
  // --------------------------------------------------------------------------

  lane_flags_t byte_zero;
  lane_flags_t equal;
  lane_flags_t less_unsigned;
  lane_flags_t less_signed;
  lane_flags_t overflow;
  lane_flags_t sum_sign;

  always_comb begin
    for (int unsigned u = 0; u < WordBytes; u++) begin
      byte_zero[u] = (operand_a[8*u+:8] ^ operand_b[8*u+:8]) == 8'h00;
      sum_sign[u]  = add_sum[8*u+7];
      overflow[u]  = (add_x[8*u+7] == add_y[8*u+7]) && (add_sum[8*u+7] != add_x[8*u+7]);
    end
  end

  // Per element, indexed by element
  assign equal = top_byte_to_element(element_and(byte_zero, alu_ctrl_i.size), alu_ctrl_i.size);
  assign less_unsigned = top_byte_to_element(~add_carry_out, alu_ctrl_i.size);
  assign less_signed = top_byte_to_element(sum_sign ^ overflow, alu_ctrl_i.size);

  always_comb begin
    unique case (alu_ctrl_i.op)
      ALU_SEQ:  alu_mask_o = equal;
      ALU_SNE:  alu_mask_o = ~equal;
      ALU_SLTU: alu_mask_o = less_unsigned;
      ALU_SLT:  alu_mask_o = less_signed;
      ALU_SLEU: alu_mask_o = less_unsigned | equal;
      ALU_SLE:  alu_mask_o = less_signed | equal;
      ALU_SGTU: alu_mask_o = ~(less_unsigned | equal);
      ALU_SGT:  alu_mask_o = ~(less_signed | equal);
      ALU_MADC: alu_mask_o = top_byte_to_element(add_carry_out, alu_ctrl_i.size);
      ALU_MSBC: alu_mask_o = top_byte_to_element(~add_carry_out, alu_ctrl_i.size);
      default:  alu_mask_o = '0;
    endcase
    alu_mask_o = alu_mask_o & element_slots(alu_ctrl_i.size);
  end

  // --------------------------------------------------------------------------
  // Shifter
  // --------------------------------------------------------------------------

  lane_word_t  shift_result;
  lane_flags_t shift_guard_unused;
  lane_flags_t shift_sticky_unused;

  ncv_ialu_shift u_shift (
      .data_i  (operand_a),
      .amount_i(operand_b),
      .size_i  (alu_ctrl_i.size),
      .left_i  (alu_ctrl_i.op == ALU_SLL),
      .arith_i (alu_ctrl_i.op == ALU_SRA),
      .result_o(shift_result),
      .guard_o (shift_guard_unused),
      .sticky_o(shift_sticky_unused)
  );

  // --------------------------------------------------------------------------
  // Result select
  // --------------------------------------------------------------------------

  lane_word_t pick_b;
  lane_word_t select_b;

  assign pick_b = bytes_to_bits(
      element_to_bytes(
          alu_ctrl_i.op inside {ALU_MINU, ALU_MAXU} ? less_unsigned : less_signed, alu_ctrl_i.size)
  );
  assign select_b = bytes_to_bits(mask_bytes);

  always_comb begin
    unique case (alu_ctrl_i.op)
      ALU_ADD, ALU_SUB, ALU_RSUB, ALU_ADC, ALU_SBC: alu_result_o = add_sum;
      ALU_AND: alu_result_o = operand_a & operand_b;
      ALU_OR: alu_result_o = operand_a | operand_b;
      ALU_XOR: alu_result_o = operand_a ^ operand_b;
      ALU_SLL, ALU_SRL, ALU_SRA: alu_result_o = shift_result;
      ALU_MINU, ALU_MIN: alu_result_o = (pick_b & operand_a) | (~pick_b & operand_b);
      ALU_MAXU, ALU_MAX: alu_result_o = (pick_b & operand_b) | (~pick_b & operand_a);
      ALU_MERGE: alu_result_o = (select_b & operand_b) | (~select_b & operand_a);
      ALU_MOVE: alu_result_o = operand_b;
      ALU_EXT: alu_result_o = operand_a;
      default: alu_result_o = '0;
    endcase
    if (alu_ctrl_i.narrow) alu_result_o = pack_narrow(alu_result_o, alu_ctrl_i.size);
  end

  // --------------------------------------------------------------------------
  // Fixed point, stage 1
  // --------------------------------------------------------------------------

  logic        fix_is_sub;
  lane_word_t  fix_y;
  lane_word_t  fix_sum;
  lane_flags_t fix_carry_out;
  lane_flags_t fix_overflow;
  lane_word_t  fix_amount;
  lane_word_t  fix_shifted;
  lane_flags_t fix_shift_guard;
  lane_flags_t fix_shift_sticky;
  lane_flags_t fix_top_bit;

  assign fix_is_sub = fix_ctrl_i.op inside {FIX_SSUBU, FIX_SSUB, FIX_ASUBU, FIX_ASUB};
  assign fix_y      = fix_is_sub ? ~fix_src1_i : fix_src1_i;

  ncv_ialu_addsub #(
      .Width(WordBits),
      .Unit (8)
  ) u_fix_adder (
      .a_i    (fix_src2_i),
      .b_i    (fix_y),
      .size_i (fix_ctrl_i.size),
      .carry_i({WordBytes{fix_is_sub}}),
      .sum_o  (fix_sum),
      .carry_o(fix_carry_out)
  );

  // vnclip takes its shift amounts packed at the narrow width
  assign fix_amount = fix_ctrl_i.op inside {FIX_NCLIPU, FIX_NCLIP} ? extend(
      fix_src1_i, fix_ctrl_i.size, EXT_VF2, 1'b0
  ) : fix_src1_i;

  ncv_ialu_shift u_fix_shift (
      .data_i  (fix_src2_i),
      .amount_i(fix_amount),
      .size_i  (fix_ctrl_i.size),
      .left_i  (1'b0),
      .arith_i (fix_ctrl_i.op inside {FIX_SSRA, FIX_NCLIP}),
      .result_o(fix_shifted),
      .guard_o (fix_shift_guard),
      .sticky_o(fix_shift_sticky)
  );

  always_comb begin
    for (int unsigned u = 0; u < WordBytes; u++) begin
      fix_overflow[u] = (fix_src2_i[8*u+7] == fix_y[8*u+7]) && (fix_sum[8*u+7] != fix_src2_i[8*u+7]);
    end
  end

  function automatic lane_flags_t top_bits(lane_word_t value);
    lane_flags_t result;
    for (int unsigned u = 0; u < WordBytes; u++) result[u] = value[8*u+7];
    return result;
  endfunction

  // Bit above the sum for averaging, per byte (used at element tops)
  always_comb begin
    unique case (fix_ctrl_i.op)
      FIX_AADDU: fix_top_bit = fix_carry_out;
      FIX_ASUBU: fix_top_bit = ~fix_carry_out;
      default:   fix_top_bit = top_bits(fix_sum) ^ fix_overflow;
    endcase
  end

  // Stage 1 results
  lane_flags_t fix_top_bytes;
  lane_word_t  stage1_value;
  lane_flags_t stage1_guard;
  lane_flags_t stage1_sticky;
  lane_flags_t stage1_overflow;

  assign fix_top_bytes = element_top_bytes(fix_ctrl_i.size);

  always_comb begin
    stage1_value    = fix_sum;
    stage1_guard    = '0;
    stage1_sticky   = '0;
    stage1_overflow = '0;
    unique case (fix_ctrl_i.op)
      FIX_SADDU:
      stage1_overflow =
          element_to_bytes(top_byte_to_element(fix_carry_out, fix_ctrl_i.size), fix_ctrl_i.size);
      FIX_SSUBU:
      stage1_overflow =
          element_to_bytes(top_byte_to_element(~fix_carry_out, fix_ctrl_i.size), fix_ctrl_i.size);
      FIX_SADD, FIX_SSUB:
      stage1_overflow =
          element_to_bytes(top_byte_to_element(fix_overflow, fix_ctrl_i.size), fix_ctrl_i.size);
      FIX_AADDU, FIX_AADD, FIX_ASUBU, FIX_ASUB: begin
        // One-bit right shift of the (size + 1)-bit sum
        for (int unsigned u = 0; u < WordBytes; u++) begin
          stage1_value[8*u+:7] = fix_sum[8*u+1+:7];
          if (fix_top_bytes[u]) stage1_value[8*u+7] = fix_top_bit[u];
          else stage1_value[8*u+7] = fix_sum[(8*u+8)%WordBits];
        end
        stage1_guard = element_lsb(fix_sum, fix_ctrl_i.size);
      end
      default: begin
        stage1_value  = fix_shifted;
        stage1_guard  = fix_shift_guard;
        stage1_sticky = fix_shift_sticky;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Stage register
  // --------------------------------------------------------------------------

  fix_ctrl_t   stage2_ctrl_q;
  lane_word_t  stage2_value_q;
  lane_flags_t stage2_guard_q;
  lane_flags_t stage2_sticky_q;
  lane_flags_t stage2_overflow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_ctrl_q <= fix_ctrl_t'('0);
    end else if (fix_enable_i) begin
      stage2_ctrl_q <= fix_ctrl_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fix_enable_i) begin
      stage2_value_q    <= stage1_value;
      stage2_guard_q    <= stage1_guard;
      stage2_sticky_q   <= stage1_sticky;
      stage2_overflow_q <= stage1_overflow;
    end
  end

  // --------------------------------------------------------------------------
  // Fixed point, stage 2
  // --------------------------------------------------------------------------

  lane_flags_t round_lsb;
  lane_flags_t round_up;
  lane_word_t  rounded;
  lane_flags_t rounded_carry_unused;

  assign round_lsb = element_lsb(stage2_value_q, stage2_ctrl_q.size);

  always_comb begin
    unique case (stage2_ctrl_q.vxrm)
      VXRM_RNU: round_up = stage2_guard_q;
      VXRM_RNE: round_up = stage2_guard_q & (stage2_sticky_q | round_lsb);
      VXRM_RDN: round_up = '0;
      default:  round_up = ~round_lsb & (stage2_guard_q | stage2_sticky_q);
    endcase
  end

  ncv_ialu_addsub #(
      .Width(WordBits),
      .Unit (8)
  ) u_round (
      .a_i    (stage2_value_q),
      .b_i    ('0),
      .size_i (stage2_ctrl_q.size),
      .carry_i(round_up),
      .sum_o  (rounded),
      .carry_o(rounded_carry_unused)
  );

  // Saturation limits
  lane_word_t  top_mask;
  lane_word_t  narrow_top_mask;
  lane_word_t  narrow_low_mask;
  lane_word_t  upper_mask;
  lane_flags_t clip_over;
  lane_flags_t result_sign;
  lane_word_t  saturated;
  lane_flags_t saturate;

  // Element top bit, narrow sign bit, bits below the narrow sign and the
  // upper half of every element
  always_comb begin
    unique case (stage2_ctrl_q.size)
      ELEM_8: begin
        top_mask        = {8{8'h80}};
        narrow_top_mask = {8{8'h08}};
        narrow_low_mask = {8{8'h07}};
        upper_mask      = {8{8'hf0}};
      end
      ELEM_16: begin
        top_mask        = {4{16'h8000}};
        narrow_top_mask = {4{16'h0080}};
        narrow_low_mask = {4{16'h007f}};
        upper_mask      = {4{16'hff00}};
      end
      ELEM_32: begin
        top_mask        = {2{32'h8000_0000}};
        narrow_top_mask = {2{32'h0000_8000}};
        narrow_low_mask = {2{32'h0000_7fff}};
        upper_mask      = {2{32'hffff_0000}};
      end
      default: begin
        top_mask        = 64'h8000_0000_0000_0000;
        narrow_top_mask = 64'h0000_0000_8000_0000;
        narrow_low_mask = 64'h0000_0000_7fff_ffff;
        upper_mask      = 64'hffff_ffff_0000_0000;
      end
    endcase
  end

  // A signed narrow value fits when its upper half and narrow sign agree
  always_comb begin
    lane_word_t  sign_region;
    lane_flags_t byte_ones;
    lane_flags_t byte_zeros;
    lane_flags_t byte_upper_zero;
    sign_region = upper_mask | narrow_top_mask;
    result_sign = element_msb(rounded, stage2_ctrl_q.size);
    for (int unsigned u = 0; u < WordBytes; u++) begin
      byte_ones[u]       = (rounded[8*u+:8] | ~sign_region[8*u+:8]) == 8'hff;
      byte_zeros[u]      = (rounded[8*u+:8] & sign_region[8*u+:8]) == 8'h00;
      byte_upper_zero[u] = (rounded[8*u+:8] & upper_mask[8*u+:8]) == 8'h00;
    end
    unique case (stage2_ctrl_q.op)
      FIX_NCLIP:
      clip_over = ~element_and(byte_ones, stage2_ctrl_q.size) & ~element_and(byte_zeros,
                                                                             stage2_ctrl_q.size);
      FIX_NCLIPU: clip_over = ~element_and(byte_upper_zero, stage2_ctrl_q.size);
      default: clip_over = '0;
    endcase
  end

  // A wrapped sum has the wrong sign, so negative means positive overflow
  always_comb begin
    lane_word_t sign_bits;
    sign_bits = bytes_to_bits(result_sign);
    unique case (stage2_ctrl_q.op)
      FIX_SADDU: saturated = '1;
      FIX_SADD, FIX_SSUB: saturated = (sign_bits & ~top_mask) | (~sign_bits & top_mask);
      FIX_NCLIP: saturated = (sign_bits & narrow_top_mask) | (~sign_bits & narrow_low_mask);
      FIX_NCLIPU: saturated = narrow_low_mask | narrow_top_mask;
      default: saturated = '0;
    endcase
    saturate = stage2_overflow_q | clip_over;
  end

  always_comb begin
    lane_word_t saturate_bits;
    saturate_bits = bytes_to_bits(saturate);
    fix_result_o  = (saturate_bits & saturated) | (~saturate_bits & rounded);
    if (stage2_ctrl_q.op inside {FIX_NCLIPU, FIX_NCLIP}) begin
      fix_result_o = pack_narrow(fix_result_o, stage2_ctrl_q.size);
    end
  end

  assign fix_saturate_o = top_byte_to_element(saturate, stage2_ctrl_q.size);

endmodule

// ============================================================================
// ncv_ialu_shift.sv
// Segmented sub-word barrel shifter with rounding bits
// ============================================================================

module ncv_ialu_shift
  import ncv_ialu_pkg::*;
(
    input  lane_word_t  data_i,
    input  lane_word_t  amount_i,
    input  elem_size_e  size_i,
    input  logic        left_i,
    input  logic        arith_i,
    output lane_word_t  result_o,
    output lane_flags_t guard_o,
    output lane_flags_t sticky_o
);

  // --------------------------------------------------------------------------
  // Shift amount per byte
  // --------------------------------------------------------------------------

  logic        [WordBytes-1:0][ShiftBits-1:0] byte_amount;
  lane_flags_t                                byte_sign;

  always_comb begin
    for (int unsigned u = 0; u < WordBytes; u++) begin
      unique case (size_i)
        ELEM_8:  byte_amount[u] = {3'b000, amount_i[8*u+:3]};
        ELEM_16: byte_amount[u] = {2'b00, amount_i[16*(u/2)+:4]};
        ELEM_32: byte_amount[u] = {1'b0, amount_i[32*(u/4)+:5]};
        default: byte_amount[u] = amount_i[5:0];
      endcase
    end
  end

  assign byte_sign = {WordBytes{arith_i}} & element_msb(data_i, size_i);

  // --------------------------------------------------------------------------
  // Right shift network
  // --------------------------------------------------------------------------

  // A left shift runs through the same network on the bit-reversed word.
  // Reversal keeps element boundaries in place, so only the amounts move.
  lane_word_t                                stage_in;
  logic       [WordBytes-1:0][ShiftBits-1:0] stage_amount;
  lane_word_t [  ShiftBits:0]                stage;
  lane_word_t                                shifted;

  always_comb begin
    for (int unsigned i = 0; i < WordBits; i++) begin
      stage_in[i] = left_i ? data_i[WordBits-1-i] : data_i[i];
    end
    for (int unsigned u = 0; u < WordBytes; u++) begin
      stage_amount[u] = left_i ? byte_amount[WordBytes-1-u] : byte_amount[u];
    end
  end

  // Bits whose source 2^k places up still lies in the same element
  function automatic lane_word_t same_element(elem_size_e size, int unsigned k);
    lane_word_t mask;
    for (int unsigned i = 0; i < WordBits; i++) begin
      mask[i] = ((i & ((8 << size) - 1)) + (1 << k)) < (8 << size);
    end
    return mask;
  endfunction

  lane_word_t fill;

  assign stage[0] = stage_in;
  assign fill     = left_i ? '0 : bytes_to_bits(byte_sign);

  for (genvar k = 0; k < ShiftBits; k++) begin : gen_stage
    lane_word_t  in_element;
    lane_word_t  select;
    lane_flags_t byte_select;

    always_comb begin
      unique case (size_i)
        ELEM_8:  in_element = same_element(ELEM_8, k);
        ELEM_16: in_element = same_element(ELEM_16, k);
        ELEM_32: in_element = same_element(ELEM_32, k);
        default: in_element = same_element(ELEM_64, k);
      endcase
      for (int unsigned u = 0; u < WordBytes; u++) byte_select[u] = stage_amount[u][k];
      select = bytes_to_bits(byte_select);
    end

    assign stage[k+1] = (~select & stage[k]) | (select & in_element & (stage[k] >> (1 << k))) |
                        (select & ~in_element & fill);
  end

  always_comb begin
    for (int unsigned i = 0; i < WordBits; i++) begin
      shifted[i] = left_i ? stage[ShiftBits][WordBits-1-i] : stage[ShiftBits][i];
    end
  end

  assign result_o = shifted;

  // --------------------------------------------------------------------------
  // Rounding bits of a right shift
  // --------------------------------------------------------------------------

  // Guard is the bit at amount - 1, sticky the OR of the bits below it.
  // Both come from a decode of the amount, not from a second shifter.
  lane_flags_t byte_guard;
  lane_flags_t byte_sticky;

  always_comb begin
    for (int unsigned u = 0; u < WordBytes; u++) begin
      byte_guard[u]  = 1'b0;
      byte_sticky[u] = 1'b0;
      for (int unsigned j = 0; j < 8; j++) begin
        logic [ShiftBits:0] position;
        unique case (size_i)
          ELEM_8:  position = 7'(j + 1);
          ELEM_16: position = 7'(8 * (u % 2) + j + 1);
          ELEM_32: position = 7'(8 * (u % 4) + j + 1);
          default: position = 7'(8 * u + j + 1);
        endcase
        if (position == {1'b0, byte_amount[u]}) byte_guard[u] = byte_guard[u] | data_i[8*u+j];
        if (position < {1'b0, byte_amount[u]}) byte_sticky[u] = byte_sticky[u] | data_i[8*u+j];
      end
    end
  end

  assign guard_o  = element_or(byte_guard, size_i);
  assign sticky_o = element_or(byte_sticky, size_i);

endmodule

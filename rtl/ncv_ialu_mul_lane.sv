// ============================================================================
// ncv_ialu_mul_lane.sv
// One 64-bit lane of the sub-word multiply-add pipe
// ============================================================================

module ncv_ialu_mul_lane
  import ncv_ialu_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        enable_i,
    input  mul_ctrl_t   ctrl_i,
    input  lane_word_t  a_i,
    input  lane_word_t  b_i,
    input  lane_word_t  addend_i,
    output lane_word_t  result_o,
    output lane_flags_t saturate_o
);

  localparam int unsigned ProductBits = 2 * WordBits;
  localparam int unsigned Rows = WordBits + 4;
  localparam int unsigned Sizes = 4;

  typedef logic [ProductBits-1:0] product_t;
  typedef lane_word_t [Sizes-1:0] size_words_t;

  function automatic int unsigned rows_after(int unsigned rows);
    return (rows / 3) * 2 + rows % 3;
  endfunction

  function automatic int unsigned level_rows(int unsigned level);
    int unsigned rows;
    rows = Rows;
    for (int unsigned l = 0; l < level; l++) rows = rows_after(rows);
    return rows;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned levels;
    levels = 0;
    while (level_rows(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned Levels = tree_levels();

  // --------------------------------------------------------------------------
  // Element layout
  // --------------------------------------------------------------------------

  // Element k of a lane word owns product field k, twice as wide, and sits
  // in its low or high half
  localparam int unsigned LowHalf = 0;
  localparam int unsigned HighHalf = 1;

  function automatic product_t to_field(lane_word_t value, elem_size_e size, int unsigned half);
    product_t field;
    field = '0;
    for (int unsigned s = 0; s < Sizes; s++) begin
      int unsigned width;
      width = 8 << s;
      if (size == elem_size_e'(s)) begin
        for (int unsigned i = 0; i < WordBits; i++) begin
          field[i+(i&~(width-1))+half*width] = value[i];
        end
      end
    end
    return field;
  endfunction

  function automatic lane_word_t from_field(product_t field, elem_size_e size, int unsigned half);
    lane_word_t value;
    value = '0;
    for (int unsigned s = 0; s < Sizes; s++) begin
      int unsigned width;
      width = 8 << s;
      if (size == elem_size_e'(s)) begin
        for (int unsigned i = 0; i < WordBits; i++) begin
          value[i] = field[i+(i&~(width-1))+half*width];
        end
      end
    end
    return value;
  endfunction

  function automatic lane_word_t element_lsbs(elem_size_e size);
    unique case (size)
      ELEM_8:  return {8{8'h01}};
      ELEM_16: return {4{16'h0001}};
      ELEM_32: return {2{32'h0000_0001}};
      default: return 64'h1;
    endcase
  endfunction

  // Sign bit of each element copied over the element
  function automatic lane_word_t element_signs(lane_word_t value, elem_size_e size);
    lane_word_t signs;
    unique case (size)
      ELEM_8:  for (int unsigned i = 0; i < WordBits; i++) signs[i] = value[i|7];
      ELEM_16: for (int unsigned i = 0; i < WordBits; i++) signs[i] = value[i|15];
      ELEM_32: for (int unsigned i = 0; i < WordBits; i++) signs[i] = value[i|31];
      default: signs = {WordBits{value[WordBits-1]}};
    endcase
    return signs;
  endfunction

  // Bits of a lane word in the same element as the given bit, per size
  function automatic size_words_t element_windows(int unsigned bit_index);
    size_words_t windows;
    for (int unsigned s = 0; s < Sizes; s++) begin
      int unsigned width;
      width      = 8 << s;
      windows[s] = ({WordBits{1'b1}} >> (WordBits - width)) << (bit_index & ~(width - 1));
    end
    return windows;
  endfunction

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------

  // Widening sources sit in the low half, so the upper half is cleared
  lane_word_t operand_a;
  lane_word_t operand_b;
  product_t   field_start;

  assign operand_a   = ctrl_i.widen ? {32'h0, a_i[31:0]} : a_i;
  assign operand_b   = ctrl_i.widen ? {32'h0, b_i[31:0]} : b_i;
  assign field_start = to_field(element_lsbs(ctrl_i.size), ctrl_i.size, LowHalf);

  // --------------------------------------------------------------------------
  // Partial products and signed corrections
  // --------------------------------------------------------------------------

  product_t [Rows-1:0] rows;

  // Row j is bit j of b times the element of a at the same place
  for (genvar j = 0; j < WordBits; j++) begin : gen_row
    localparam size_words_t Window = element_windows(j);

    lane_word_t partner;

    assign partner = operand_a & Window[ctrl_i.size] & {WordBits{operand_b[j]}};
    assign rows[j] = product_t'(partner) << j;
  end

  // A signed source is its unsigned value less 2^w times its sign, so the
  // upper half of each product field gets minus the other source for every
  // negative source. Both corrections enter inverted, and one constant row
  // adds the two ones that complete the negations.
  lane_word_t correct_a;
  lane_word_t correct_b;

  assign correct_a = {WordBits{ctrl_i.a_signed}} & element_signs(
      operand_a, ctrl_i.size
  ) & operand_b;
  assign correct_b = {WordBits{ctrl_i.b_signed}} & element_signs(
      operand_b, ctrl_i.size
  ) & operand_a;

  assign rows[WordBits] = to_field(~correct_a, ctrl_i.size, HighHalf);
  assign rows[WordBits+1] = to_field(~correct_b, ctrl_i.size, HighHalf);
  assign rows[WordBits+2] = to_field(element_lsbs(ctrl_i.size), ctrl_i.size, HighHalf) << 1;

  // Accumulator, inverted for the negated forms
  product_t addend;

  always_comb begin
    if (!ctrl_i.accumulate) addend = '0;
    else if (ctrl_i.widen) addend = product_t'(addend_i);
    else addend = to_field(addend_i, ctrl_i.size, LowHalf);
  end

  assign rows[WordBits+3] = ctrl_i.negate ? ~addend : addend;

  // --------------------------------------------------------------------------
  // Carry-save tree
  // --------------------------------------------------------------------------

  // Carries leaving a product field are dropped, so every field sums
  // modulo its own width, as the final adder does.
  for (genvar l = 0; l < Levels; l++) begin : gen_level
    localparam int unsigned InRows = level_rows(l);
    localparam int unsigned OutRows = level_rows(l + 1);
    localparam int unsigned Groups = InRows / 3;

    product_t level_in [ InRows];
    product_t level_out[OutRows];

    for (genvar r = 0; r < InRows; r++) begin : gen_in
      if (l == 0) begin : gen_first
        assign level_in[r] = rows[r];
      end else begin : gen_next
        assign level_in[r] = gen_level[l-1].level_out[r];
      end
    end

    for (genvar g = 0; g < Groups; g++) begin : gen_group
      product_t x;
      product_t y;
      product_t z;
      assign x                = level_in[3*g];
      assign y                = level_in[3*g+1];
      assign z                = level_in[3*g+2];
      assign level_out[2*g]   = x ^ y ^ z;
      assign level_out[2*g+1] = ((x & y | x & z | y & z) << 1) & ~field_start;
    end

    for (genvar r = 0; r < InRows % 3; r++) begin : gen_pass
      assign level_out[2*Groups+r] = level_in[3*Groups+r];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1 register
  // --------------------------------------------------------------------------

  // Top byte of each element holds 0x80 in the minimum value, the others 0x00
  lane_flags_t top_bytes;
  lane_flags_t byte_min_a;
  lane_flags_t byte_min_b;
  lane_flags_t both_min;

  always_comb begin
    unique case (ctrl_i.size)
      ELEM_8:  top_bytes = 8'hff;
      ELEM_16: top_bytes = 8'haa;
      ELEM_32: top_bytes = 8'h88;
      default: top_bytes = 8'h80;
    endcase
    for (int unsigned u = 0; u < WordBytes; u++) begin
      byte_min_a[u] = operand_a[8*u+:8] == {top_bytes[u], 7'h00};
      byte_min_b[u] = operand_b[8*u+:8] == {top_bytes[u], 7'h00};
    end
    both_min = element_and(byte_min_a, ctrl_i.size) & element_and(byte_min_b, ctrl_i.size);
  end

  typedef struct packed {
    mul_part_e  part;
    elem_size_e size;
    logic       widen;
    vxrm_e      vxrm;
  } output_ctrl_t;

  output_ctrl_t stage2_ctrl_q;
  logic         stage2_negate_q;
  product_t     stage2_sum_q;
  product_t     stage2_carry_q;
  lane_flags_t  stage2_both_min_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_ctrl_q   <= output_ctrl_t'('0);
      stage2_negate_q <= 1'b0;
    end else if (enable_i) begin
      stage2_ctrl_q.part  <= ctrl_i.part;
      stage2_ctrl_q.size  <= ctrl_i.size;
      stage2_ctrl_q.widen <= ctrl_i.widen;
      stage2_ctrl_q.vxrm  <= ctrl_i.vxrm;
      stage2_negate_q     <= ctrl_i.negate;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      stage2_sum_q      <= gen_level[Levels-1].level_out[0];
      stage2_carry_q    <= gen_level[Levels-1].level_out[1];
      stage2_both_min_q <= both_min;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: field-split carry-propagate adder
  // --------------------------------------------------------------------------

  product_t                      product;
  logic     [ProductBits/16-1:0] product_carry_unused;

  ncv_ialu_addsub #(
      .Width(ProductBits),
      .Unit (16)
  ) u_final_adder (
      .a_i    (stage2_sum_q),
      .b_i    (stage2_carry_q),
      .size_i (stage2_ctrl_q.size),
      .carry_i('0),
      .sum_o  (product),
      .carry_o(product_carry_unused)
  );

  output_ctrl_t stage3_ctrl_q;
  product_t     stage3_product_q;
  lane_flags_t  stage3_both_min_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage3_ctrl_q <= output_ctrl_t'('0);
    end else if (enable_i) begin
      stage3_ctrl_q <= stage2_ctrl_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      stage3_product_q  <= stage2_negate_q ? ~product : product;
      stage3_both_min_q <= stage2_both_min_q;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: element select, rounding and saturation
  // --------------------------------------------------------------------------

  lane_word_t low_part;
  lane_word_t high_part;
  lane_word_t frac_part;

  // The vsmul fraction starts one bit below the high half
  assign low_part  = from_field(stage3_product_q, stage3_ctrl_q.size, LowHalf);
  assign high_part = from_field(stage3_product_q, stage3_ctrl_q.size, HighHalf);
  assign frac_part = from_field(stage3_product_q << 1, stage3_ctrl_q.size, HighHalf);

  // Guard, sticky and fraction LSB of the element that holds each byte
  lane_flags_t [Sizes-1:0] size_guard;
  lane_flags_t [Sizes-1:0] size_sticky;
  lane_flags_t [Sizes-1:0] size_lsb;

  for (genvar s = 0; s < Sizes; s++) begin : gen_round_size
    localparam int unsigned Width = 8 << s;

    for (genvar u = 0; u < WordBytes; u++) begin : gen_byte
      localparam int unsigned Base = 2 * ((8 * u) & ~(Width - 1));

      assign size_guard[s][u]  = stage3_product_q[Base+Width-2];
      assign size_sticky[s][u] = |stage3_product_q[Base+:Width-2];
      assign size_lsb[s][u]    = stage3_product_q[Base+Width-1];
    end
  end

  lane_flags_t frac_guard;
  lane_flags_t frac_sticky;
  lane_flags_t round_lsb;
  lane_flags_t round_up;
  lane_word_t  rounded;
  lane_flags_t rounded_carry_unused;

  assign frac_guard  = size_guard[stage3_ctrl_q.size];
  assign frac_sticky = size_sticky[stage3_ctrl_q.size];
  assign round_lsb   = size_lsb[stage3_ctrl_q.size];

  always_comb begin
    unique case (stage3_ctrl_q.vxrm)
      VXRM_RNU: round_up = frac_guard;
      VXRM_RNE: round_up = frac_guard & (frac_sticky | round_lsb);
      VXRM_RDN: round_up = '0;
      default:  round_up = ~round_lsb & (frac_guard | frac_sticky);
    endcase
  end

  ncv_ialu_addsub #(
      .Width(WordBits),
      .Unit (8)
  ) u_round (
      .a_i    (frac_part),
      .b_i    ('0),
      .size_i (stage3_ctrl_q.size),
      .carry_i(round_up),
      .sum_o  (rounded),
      .carry_o(rounded_carry_unused)
  );

  // Only the product of two minimum values leaves the vsmul range
  lane_flags_t saturate;
  lane_word_t  max_positive;

  always_comb begin
    unique case (stage3_ctrl_q.size)
      ELEM_8:  max_positive = {8{8'h7f}};
      ELEM_16: max_positive = {4{16'h7fff}};
      ELEM_32: max_positive = {2{32'h7fff_ffff}};
      default: max_positive = 64'h7fff_ffff_ffff_ffff;
    endcase
    saturate = stage3_ctrl_q.part == MUL_FRAC ? stage3_both_min_q : '0;
  end

  always_comb begin
    lane_word_t saturate_bits;
    saturate_bits = bytes_to_bits(saturate);
    if (stage3_ctrl_q.widen) begin
      result_o = stage3_product_q[WordBits-1:0];
    end else begin
      unique case (stage3_ctrl_q.part)
        MUL_HIGH: result_o = high_part;
        MUL_FRAC: result_o = (saturate_bits & max_positive) | (~saturate_bits & rounded);
        default:  result_o = low_part;
      endcase
    end
  end

  assign saturate_o = top_byte_to_element(saturate, stage3_ctrl_q.size);

endmodule

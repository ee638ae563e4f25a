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

  typedef logic [ProductBits-1:0] product_t;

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
  // Operands
  // --------------------------------------------------------------------------

  // Widening sources sit in the low half, so the upper half is cleared
  lane_word_t  operand_a;
  lane_word_t  operand_b;
  lane_word_t  element_bits;
  product_t    field_start;
  int unsigned element_width;

  lane_word_t  element_ones;

  assign element_width = 8 << ctrl_i.size;
  assign element_ones  = {WordBits{1'b1}} >> (WordBits - element_width);
  assign operand_a     = ctrl_i.widen ? {32'h0, a_i[31:0]} : a_i;
  assign operand_b     = ctrl_i.widen ? {32'h0, b_i[31:0]} : b_i;

  always_comb begin
    for (int unsigned i = 0; i < ProductBits; i++) begin
      field_start[i] = (i & (2 * element_width - 1)) == 0;
    end
    for (int unsigned i = 0; i < WordBits; i++) begin
      element_bits[i] = (i & (element_width - 1)) == 0;
    end
  end

  // --------------------------------------------------------------------------
  // Partial products and signed corrections
  // --------------------------------------------------------------------------

  // A signed source is its unsigned value less 2^w times its sign, so the
  // upper half of each product field gets minus the other source for every
  // negative source. Both corrections enter inverted, and one constant row
  // adds the two ones that complete the negations.
  product_t [Rows-1:0] rows;

  always_comb begin
    lane_word_t a_sign_bits;
    lane_word_t b_sign_bits;
    lane_word_t correct_a;
    lane_word_t correct_b;
    product_t   addend;
    lane_word_t row_bits;

    for (int unsigned j = 0; j < WordBits; j++) begin
      row_bits = operand_a & (element_ones << (j & ~(element_width - 1))) &
                 {WordBits{operand_b[j]}};
      rows[j] = product_t'(row_bits) << j;
    end

    for (int unsigned i = 0; i < WordBits; i++) begin
      a_sign_bits[i] = ctrl_i.a_signed & operand_a[6'(i|(element_width-1))];
      b_sign_bits[i] = ctrl_i.b_signed & operand_b[6'(i|(element_width-1))];
    end
    correct_a = a_sign_bits & operand_b;
    correct_b = b_sign_bits & operand_a;

    rows[WordBits] = '0;
    rows[WordBits+1] = '0;
    rows[WordBits+2] = '0;
    for (int unsigned i = 0; i < WordBits; i++) begin
      int unsigned field_bit;
      field_bit = 2 * (i & ~(element_width - 1)) + element_width + (i & (element_width - 1));
      rows[WordBits][field_bit] = ~correct_a[i];
      rows[WordBits+1][field_bit] = ~correct_b[i];
      if (element_bits[i]) rows[WordBits+2][field_bit+1] = 1'b1;
    end

    // Accumulator, inverted for the negated forms
    addend = '0;
    if (ctrl_i.widen) begin
      addend[WordBits-1:0] = addend_i;
    end else begin
      for (int unsigned i = 0; i < WordBits; i++) begin
        addend[2*(i&~(element_width-1))+(i&(element_width-1))] = addend_i[i];
      end
    end
    if (!ctrl_i.accumulate) addend = '0;
    rows[WordBits+3] = ctrl_i.negate ? ~addend : addend;
  end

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

  lane_flags_t byte_min_a;
  lane_flags_t byte_min_b;
  lane_flags_t both_min;

  always_comb begin
    for (int unsigned u = 0; u < WordBytes; u++) begin
      logic top_byte;
      top_byte      = (u & 32'(byte_index_mask(ctrl_i.size))) == 32'(byte_index_mask(ctrl_i.size));
      byte_min_a[u] = operand_a[8*u+:8] == (top_byte ? 8'h80 : 8'h00);
      byte_min_b[u] = operand_b[8*u+:8] == (top_byte ? 8'h80 : 8'h00);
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
  product_t    stage3_product_q;
  lane_flags_t stage3_both_min_q;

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

  lane_word_t  low_part;
  lane_word_t  high_part;
  lane_word_t  frac_part;
  lane_flags_t frac_guard;
  lane_flags_t frac_sticky;

  always_comb begin
    int unsigned width;
    width       = 8 << stage3_ctrl_q.size;
    frac_guard  = '0;
    frac_sticky = '0;
    for (int unsigned i = 0; i < WordBits; i++) begin
      int unsigned base;
      int unsigned offset;
      base         = 2 * (i & ~(width - 1));
      offset       = i & (width - 1);
      low_part[i]  = stage3_product_q[base+offset];
      high_part[i] = stage3_product_q[base+width+offset];
      frac_part[i] = stage3_product_q[base+width-1+offset];
    end
    for (int unsigned u = 0; u < WordBytes; u++) begin
      int unsigned base;
      lane_word_t  low_ones;
      product_t    below_guard;
      base           = 2 * ((8 * u) & ~(width - 1));
      low_ones       = {WordBits{1'b1}} >> (WordBits + 2 - width);
      below_guard    = product_t'(low_ones) << base;
      frac_guard[u]  = stage3_product_q[base+width-2];
      frac_sticky[u] = |(stage3_product_q & below_guard);
    end
  end

  lane_flags_t round_lsb;
  lane_flags_t round_up;
  lane_word_t  rounded;
  lane_flags_t rounded_carry_unused;

  always_comb begin
    for (int unsigned u = 0; u < WordBytes; u++) begin
      round_lsb[u] = frac_part[8*(u&~32'(byte_index_mask(stage3_ctrl_q.size)))];
    end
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
    for (int unsigned i = 0; i < WordBits; i++) begin
      max_positive[i] = (i & ((8 << stage3_ctrl_q.size) - 1)) != (8 << stage3_ctrl_q.size) - 1;
    end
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

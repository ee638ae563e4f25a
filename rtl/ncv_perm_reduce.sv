// ============================================================================
// ncv_perm_reduce.sv
// Integer reduction operand select and accumulate
// ============================================================================

module ncv_perm_reduce
  import ncv_pkg::*;
#(
    parameter int unsigned Lanes      = NumLanes,
    // Derived
    parameter int unsigned Passes     = NumLanes / Lanes,
    parameter int unsigned PassW      = Passes > 1 ? $clog2(Passes) : 1,
    parameter int unsigned ChunkBits  = Lanes * LaneBits,
    parameter int unsigned ChunkBytes = ChunkBits / 8
) (
    input  perm_op_e                     op_i,
    input  eew_e                         sew_i,
    input  beat_idx_t                    beat_i,
    input  logic                         half_i,
    input  logic        [     PassW-1:0] pass_i,
    input  vl_t                          vl_i,
    input  logic                         masked_i,
    input  logic        [      Vlen-1:0] mask_i,
    input  logic        [2*NumLanes-1:0] mask_poison_i,
    input  vrf_rd_rsp_t                  src_i,
    input  logic        [ ChunkBits-1:0] acc_i,
    input  logic        [ ChunkBits-1:0] init_i,
    input  logic        [           2:0] fold_i,
    input  logic                         fold_step_i,
    input  logic                         final_step_i,
    output eew_e                         acc_eew_o,
    output logic        [ ChunkBits-1:0] identity_o,
    output logic        [ChunkBytes-1:0] poison_o,
    output logic        [ ChunkBits-1:0] result_o
);

  localparam int unsigned ByteAddrW = BeatIdxW + $clog2(BeatBytes);

  logic                     widening;
  logic                     red_signed;
  perm_op_e                 alu_op;
  eew_e                     acc_eew;
  logic     [          3:0] sew_bytes;

  // The accumulator is one pass of lane words wide, and pass p adds the
  // bytes of pass p of each source beat to it. The integer operators are
  // associative and commutative, so the other order gives the same result.
  logic     [ChunkBits-1:0] red_operand;
  logic     [ChunkBits-1:0] red_identity;
  logic     [ChunkBits-1:0] alu_a;
  logic     [ChunkBits-1:0] alu_b;

  assign widening   = op_i inside {PermWredsumu, PermWredsum, PermFwredusum, PermFwredosum};
  assign acc_eew    = widening ? eew_e'(sew_i + 2'd1) : sew_i;
  assign red_signed = (op_i == PermWredsum);
  assign alu_op     = widening ? PermRedsum : op_i;
  assign sew_bytes  = eew_bytes(sew_i);
  assign acc_eew_o  = acc_eew;
  assign identity_o = red_identity;

  always_comb begin
    automatic logic [3:0] acc_bytes = eew_bytes(acc_eew);
    for (int unsigned byte_idx = 0; byte_idx < ChunkBytes; byte_idx++) begin
      automatic logic top = ((4'(byte_idx) & (acc_bytes - 4'd1)) == (acc_bytes - 4'd1));
      unique case (op_i)
        PermRedand, PermRedminu: red_identity[8*byte_idx+:8] = 8'hff;
        PermRedmin:              red_identity[8*byte_idx+:8] = top ? 8'h7f : 8'hff;
        PermRedmax:              red_identity[8*byte_idx+:8] = top ? 8'h80 : 8'h00;
        default:                 red_identity[8*byte_idx+:8] = 8'h00;
      endcase
    end
  end

  // Active source elements, widened for vwredsum(u), identity elsewhere
  always_comb begin
    automatic logic [3:0] acc_bytes = eew_bytes(acc_eew);
    for (int unsigned byte_idx = 0; byte_idx < ChunkBytes; byte_idx++) begin
      automatic logic [          4:0] beat_byte = 5'((32'(pass_i) * ChunkBytes) | byte_idx);
      automatic logic [          4:0] src_byte;
      automatic logic [          4:0] src_top;
      automatic logic [ByteAddrW-1:0] src_addr;
      automatic vl_t                  elem;
      automatic logic [          4:0] pos = beat_byte & 5'(acc_bytes - 4'd1);
      automatic logic [          4:0] elem_in_beat = beat_byte >> acc_eew;
      automatic logic                 extend;

      if (widening) begin
        src_byte = {half_i, 4'd0} + (elem_in_beat << sew_i) + (pos & 5'(sew_bytes - 4'd1));
        src_top  = {half_i, 4'd0} + (elem_in_beat << sew_i) + 5'(sew_bytes - 4'd1);
        extend   = (pos >= 5'(sew_bytes));
      end else begin
        src_byte = beat_byte;
        src_top  = beat_byte;
        extend   = 1'b0;
      end

      src_addr           = {beat_i, src_byte};
      elem               = vl_t'(src_addr) >> sew_i;

      poison_o[byte_idx] = 1'b0;
      if (elem < vl_i) begin
        if (masked_i && mask_poison_i[elem[ElemW-1:6]]) begin
          poison_o[byte_idx] = 1'b1;
        end else if (!masked_i || mask_i[elem[ElemW-1:0]]) begin
          poison_o[byte_idx] = src_i.poison[src_top[4:3]];
        end
      end

      if ((elem >= vl_i) || (masked_i && !mask_i[elem[ElemW-1:0]])) begin
        red_operand[8*byte_idx+:8] = red_identity[8*byte_idx+:8];
      end else if (extend) begin
        red_operand[8*byte_idx+:8] = {8{red_signed && src_i.data[8*src_top+7]}};
      end else begin
        red_operand[8*byte_idx+:8] = src_i.data[8*src_byte+:8];
      end
    end
  end

  always_comb begin
    alu_a = acc_i;
    alu_b = red_operand;
    if (fold_step_i) begin
      alu_b = acc_i >> (ChunkBits >> (32'(fold_i) + 1));
    end else if (final_step_i) begin
      alu_b = init_i;
    end
  end

  ncv_perm_redalu #(
      .Lanes(Lanes)
  ) u_redalu (
      .a_i     (alu_a),
      .b_i     (alu_b),
      .eew_i   (acc_eew),
      .op_i    (alu_op),
      .result_o(result_o)
  );

endmodule

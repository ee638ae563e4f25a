// ============================================================================
// ncv_perm_redalu.sv
// Sub-word integer operations for reductions
// ============================================================================

module ncv_perm_redalu
  import ncv_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    // Derived
    parameter int unsigned Width = Lanes * LaneBits
) (
    input  logic     [Width-1:0] a_i,
    input  logic     [Width-1:0] b_i,
    input  eew_e                 eew_i,
    input  perm_op_e             op_i,
    output logic     [Width-1:0] result_o
);

  localparam int unsigned LaneBytes = LaneBits / 8;
  localparam int unsigned GuardW = LaneBytes * 9;
  localparam int unsigned Bytes = Width / 8;
  localparam int unsigned ByteIdxW = $clog2(Bytes);

  logic       subtract;
  logic       take_min;
  logic       is_signed;
  logic [3:0] elem_bytes;

  always_comb begin
    subtract  = 1'b0;
    take_min  = 1'b0;
    is_signed = 1'b0;
    unique case (op_i)
      PermRedminu: begin
        subtract = 1'b1;
        take_min = 1'b1;
      end
      PermRedmin: begin
        subtract  = 1'b1;
        take_min  = 1'b1;
        is_signed = 1'b1;
      end
      PermRedmaxu: begin
        subtract = 1'b1;
      end
      PermRedmax: begin
        subtract  = 1'b1;
        is_signed = 1'b1;
      end
      default: ;
    endcase
  end

  assign elem_bytes = eew_bytes(eew_i);

  // --------------------------------------------------------------------------
  // Carry-split adder per lane
  // --------------------------------------------------------------------------

  // A guard bit follows every byte. Inside an element the guards are
  // (1, 0) and pass the carry on. At an element boundary they are (0, 0)
  // for an add and (1, 1) for a subtract, which kills the carry or forces
  // the next element's +1, and the guard's sum bit keeps the element's
  // carry out.
  logic [Lanes-1:0][GuardW-1:0] guard_a;
  logic [Lanes-1:0][GuardW-1:0] guard_b;
  logic [Lanes-1:0][GuardW-1:0] guard_sum;
  logic [Width-1:0]             sum;
  logic [Bytes-1:0]             byte_carry;
  logic [Bytes-1:0]             boundary;

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < Bytes; byte_idx++) begin
      boundary[byte_idx] = ((4'(byte_idx + 1) & (elem_bytes - 4'd1)) == 4'd0);
    end

    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      for (int unsigned byte_idx = 0; byte_idx < LaneBytes; byte_idx++) begin
        automatic int unsigned flat = lane * LaneBytes + byte_idx;
        automatic logic [7:0] a_byte = a_i[8*flat+:8];
        automatic logic [7:0] b_byte = b_i[8*flat+:8];
        guard_a[lane][9*byte_idx+:9] = {boundary[flat] ? subtract : 1'b1, a_byte};
        guard_b[lane][9*byte_idx+:9] = {
          boundary[flat] ? subtract : 1'b0, subtract ? ~b_byte : b_byte
        };
      end
      guard_sum[lane] = guard_a[lane] + guard_b[lane] + GuardW'(subtract);
      for (int unsigned byte_idx = 0; byte_idx < LaneBytes; byte_idx++) begin
        sum[8*(lane*LaneBytes+byte_idx)+:8] = guard_sum[lane][9*byte_idx+:8];
        byte_carry[lane*LaneBytes+byte_idx] = guard_sum[lane][9*byte_idx+8];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Compare and select
  // --------------------------------------------------------------------------

  logic [Bytes-1:0] elem_a_less;
  logic [Bytes-1:0] pick_a;

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < Bytes; byte_idx++) begin
      automatic logic sign_a = a_i[8*byte_idx+7];
      automatic logic sign_b = b_i[8*byte_idx+7];
      automatic logic sign_diff = sum[8*byte_idx+7];
      if (is_signed) begin
        elem_a_less[byte_idx] = (sign_a != sign_b) ? sign_a : sign_diff;
      end else begin
        elem_a_less[byte_idx] = !byte_carry[byte_idx];
      end
    end

    // Every byte follows the decision made at its element's top byte
    for (int unsigned byte_idx = 0; byte_idx < Bytes; byte_idx++) begin
      automatic
      logic [ByteIdxW-1:0]
      top = ByteIdxW'(byte_idx) | (ByteIdxW'(elem_bytes) - ByteIdxW'(1));
      pick_a[byte_idx] = take_min ? elem_a_less[top] : !elem_a_less[top];
    end
  end

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < Bytes; byte_idx++) begin
      unique case (op_i)
        PermRedand: result_o[8*byte_idx+:8] = a_i[8*byte_idx+:8] & b_i[8*byte_idx+:8];
        PermRedor:  result_o[8*byte_idx+:8] = a_i[8*byte_idx+:8] | b_i[8*byte_idx+:8];
        PermRedxor: result_o[8*byte_idx+:8] = a_i[8*byte_idx+:8] ^ b_i[8*byte_idx+:8];
        PermRedminu, PermRedmin, PermRedmaxu, PermRedmax: begin
          result_o[8*byte_idx+:8] = pick_a[byte_idx] ? a_i[8*byte_idx+:8] : b_i[8*byte_idx+:8];
        end
        default:    result_o[8*byte_idx+:8] = sum[8*byte_idx+:8];
      endcase
    end
  end

endmodule

// ============================================================================
// ncv_perm_xbar.sv
// Byte crossbar from two beats onto one beat
// ============================================================================

// Output byte j takes input byte index_i[j] of the 64-byte pair {high, low},
// with its lane poison, or zero when zero_i[j] is set.
module ncv_perm_xbar
  import ncv_pkg::*;
#(
    parameter int unsigned OutBytes = BeatBytes
) (
    input  beat_t                            low_i,
    input  lane_mask_t                       low_poison_i,
    input  beat_t                            high_i,
    input  lane_mask_t                       high_poison_i,
    input  logic       [  OutBytes-1:0][5:0] index_i,
    input  logic       [  OutBytes-1:0]      zero_i,
    output logic       [8*OutBytes-1:0]      data_o,
    output logic       [  OutBytes-1:0]      poison_o
);

  localparam int unsigned PairBytes = 2 * BeatBytes;
  localparam int unsigned LaneBytes = LaneBits / 8;

  logic [PairBytes-1:0][7:0] pair_bytes;
  logic [PairBytes-1:0]      pair_poison;

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < BeatBytes; byte_idx++) begin
      pair_bytes[byte_idx]            = low_i[8*byte_idx+:8];
      pair_bytes[byte_idx+BeatBytes]  = high_i[8*byte_idx+:8];
      pair_poison[byte_idx]           = low_poison_i[byte_idx/LaneBytes];
      pair_poison[byte_idx+BeatBytes] = high_poison_i[byte_idx/LaneBytes];
    end
  end

  always_comb begin
    for (int unsigned out_idx = 0; out_idx < OutBytes; out_idx++) begin
      if (zero_i[out_idx]) begin
        data_o[8*out_idx+:8] = 8'h00;
        poison_o[out_idx]    = 1'b0;
      end else begin
        data_o[8*out_idx+:8] = pair_bytes[index_i[out_idx]];
        poison_o[out_idx]    = pair_poison[index_i[out_idx]];
      end
    end
  end

endmodule

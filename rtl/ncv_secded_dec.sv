// ============================================================================
// ncv_secded_dec.sv
// Hsiao (72,64) SECDED decoder with poison detection
// ============================================================================

module ncv_secded_dec
  import ncv_secded_pkg::*;
(
    input  logic [CodeWidth-1:0] code_i,
    output logic [DataWidth-1:0] data_o,
    output logic                 corrected_o,
    output logic                 uncorrectable_o,
    output logic                 poison_o
);

  // --------------------------------------------------------------------------
  // Syndrome
  // --------------------------------------------------------------------------
  logic      [DataWidth-1:0] data_in;
  syndrome_t                 check_in;
  syndrome_t                 syndrome;

  assign data_in  = code_i[DataWidth-1:0];
  assign check_in = code_i[CodeWidth-1:DataWidth];
  assign syndrome = check_in ^ check_bits(data_in);

  // --------------------------------------------------------------------------
  // Error location
  // --------------------------------------------------------------------------
  logic [DataWidth-1:0] data_flip;
  logic                 check_hit;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      data_flip[bit_index] = (syndrome == DataColumn[bit_index]);
    end
  end

  // Check bit columns are the unit vectors
  assign check_hit = ($countones(syndrome) == 1);

  // --------------------------------------------------------------------------
  // Classification
  // --------------------------------------------------------------------------
  logic syndrome_zero;
  logic syndrome_poison;

  assign syndrome_zero   = (syndrome == '0);
  assign syndrome_poison = (syndrome == PoisonSyndrome);

  assign data_o          = data_in ^ data_flip;
  assign corrected_o     = (|data_flip) | check_hit;
  assign poison_o        = syndrome_poison;
  assign uncorrectable_o = !syndrome_zero && !syndrome_poison && !corrected_o;

endmodule

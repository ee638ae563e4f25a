// ============================================================================
// ncv_secded_enc.sv
// Hsiao (72,64) SECDED encoder with poison
// ============================================================================

module ncv_secded_enc
  import ncv_secded_pkg::*;
(
    input  logic [DataWidth-1:0] data_i,
    input  logic                 poison_i,
    output logic [CodeWidth-1:0] code_o
);

  syndrome_t check;

  always_comb begin
    check = check_bits(data_i);
    if (poison_i) begin
      check ^= PoisonSyndrome;
    end
  end

  assign code_o = {check, data_i};

endmodule

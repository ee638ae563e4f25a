// ============================================================================
// ncv_secded_tb.sv
// Unit test top for the SECDED encoder and decoder
// ============================================================================

module ncv_secded_tb (
    input  logic [63:0] enc_data_i,
    input  logic        enc_poison_i,
    output logic [71:0] enc_code_o,
    input  logic [71:0] dec_code_i,
    output logic [63:0] dec_data_o,
    output logic        dec_corrected_o,
    output logic        dec_uncorrectable_o,
    output logic        dec_poison_o
);

  ncv_secded_enc u_enc (
      .data_i  (enc_data_i),
      .poison_i(enc_poison_i),
      .code_o  (enc_code_o)
  );

  ncv_secded_dec u_dec (
      .code_i         (dec_code_i),
      .data_o         (dec_data_o),
      .corrected_o    (dec_corrected_o),
      .uncorrectable_o(dec_uncorrectable_o),
      .poison_o       (dec_poison_o)
  );

endmodule

// ============================================================================
// asap7_seq.v
// Flip-flop models of the ASAP7 cells for Verilator
// ============================================================================

module DFFHQNx1_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input      D;
  input      CLK;

  always @(posedge CLK) QN <= ~D;

endmodule

module DFFHQNx2_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input      D;
  input      CLK;

  always @(posedge CLK) QN <= ~D;

endmodule

module DFFHQNx3_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input      D;
  input      CLK;

  always @(posedge CLK) QN <= ~D;

endmodule

module DFFHQx4_ASAP7_75t_R (Q, D, CLK);
  output reg Q;
  input      D;
  input      CLK;

  always @(posedge CLK) Q <= D;

endmodule

module DFFLQNx1_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input      D;
  input      CLK;

  always @(negedge CLK) QN <= ~D;

endmodule

module DFFLQNx2_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input      D;
  input      CLK;

  always @(negedge CLK) QN <= ~D;

endmodule

module DFFLQNx3_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input      D;
  input      CLK;

  always @(negedge CLK) QN <= ~D;

endmodule

module DFFLQx4_ASAP7_75t_R (Q, D, CLK);
  output reg Q;
  input      D;
  input      CLK;

  always @(negedge CLK) Q <= D;

endmodule

// SETN wins over RESETN, as in the table of the flow's model
module DFFASRHQNx1_ASAP7_75t_R (QN, D, RESETN, SETN, CLK);
  output reg QN;
  input      D;
  input      RESETN;
  input      SETN;
  input      CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end

endmodule

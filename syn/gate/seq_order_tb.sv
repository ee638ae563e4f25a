// ============================================================================
// seq_order_tb.sv
// Flip-flop chains of the ASAP7 cells in both orders
// ============================================================================

`timescale 1ns / 1ps

module seq_order_tb;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int Stages = 4;
  localparam int Chains = 4;
  localparam int Cycles = 64;
  localparam int Settle = Stages + 1;

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  logic              clk;
  logic              rst_n;
  logic [Chains-1:0] data;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Chains
  // --------------------------------------------------------------------------

  // Chains 0 and 1 hold DFFHQx4 cells, chains 2 and 3 DFFASRHQNx1 cells. The
  // even chain lists its first stage first and the odd chain its last stage
  // first, because under Verilator the result of the flow's tables depends
  // on that order.
  wire [Stages-1:0] plain_forward;
  wire [Stages-1:0] plain_reverse;
  wire [Stages-1:0] reset_forward_n;
  wire [Stages-1:0] reset_reverse_n;

  DFFHQx4_ASAP7_75t_R u_plain_forward_0 (
      .Q  (plain_forward[0]),
      .D  (data[0]),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_plain_forward_1 (
      .Q  (plain_forward[1]),
      .D  (plain_forward[0]),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_plain_forward_2 (
      .Q  (plain_forward[2]),
      .D  (plain_forward[1]),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_plain_forward_3 (
      .Q  (plain_forward[3]),
      .D  (plain_forward[2]),
      .CLK(clk)
  );

  DFFHQx4_ASAP7_75t_R u_plain_reverse_3 (
      .Q  (plain_reverse[3]),
      .D  (plain_reverse[2]),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_plain_reverse_2 (
      .Q  (plain_reverse[2]),
      .D  (plain_reverse[1]),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_plain_reverse_1 (
      .Q  (plain_reverse[1]),
      .D  (plain_reverse[0]),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_plain_reverse_0 (
      .Q  (plain_reverse[0]),
      .D  (data[1]),
      .CLK(clk)
  );

  // Each stage takes the inverted output of the one before, so every stage
  // holds its input bit inverted an odd or even number of times
  DFFASRHQNx1_ASAP7_75t_R u_reset_forward_0 (
      .QN    (reset_forward_n[0]),
      .D     (data[2]),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_reset_forward_1 (
      .QN    (reset_forward_n[1]),
      .D     (reset_forward_n[0]),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_reset_forward_2 (
      .QN    (reset_forward_n[2]),
      .D     (reset_forward_n[1]),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_reset_forward_3 (
      .QN    (reset_forward_n[3]),
      .D     (reset_forward_n[2]),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
  );

  DFFASRHQNx1_ASAP7_75t_R u_reset_reverse_3 (
      .QN    (reset_reverse_n[3]),
      .D     (reset_reverse_n[2]),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_reset_reverse_2 (
      .QN    (reset_reverse_n[2]),
      .D     (reset_reverse_n[1]),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_reset_reverse_1 (
      .QN    (reset_reverse_n[1]),
      .D     (reset_reverse_n[0]),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_reset_reverse_0 (
      .QN    (reset_reverse_n[0]),
      .D     (data[3]),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
  );

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------

  logic [Stages-1:0] expected[Chains];

  always @(posedge clk) begin
    for (int chain = 0; chain < Chains; chain++) begin
      expected[chain] <= {expected[chain][Stages-2:0], data[chain]};
    end
  end

  function automatic logic [Stages-1:0] observed(input int chain);
    logic [Stages-1:0] value;
    case (chain)
      0:       value = plain_forward;
      1:       value = plain_reverse;
      2:       value = reset_forward_n;
      default: value = reset_reverse_n;
    endcase

    // Undo the inversions of the reset chains
    if (chain >= 2) begin
      for (int stage = 0; stage < Stages; stage++) begin
        if (stage % 2 == 0) value[stage] = ~value[stage];
      end
    end
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Check
  // --------------------------------------------------------------------------

  int errors [Chains];
  int checks;
  int total;

  initial begin
    rst_n  = 1'b0;
    data   = '0;
    checks = 0;
    for (int chain = 0; chain < Chains; chain++) errors[chain] = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle >= Settle) begin
        for (int chain = 0; chain < Chains; chain++) begin
          checks++;
          if (observed(chain) !== expected[chain]) errors[chain]++;
        end
      end
      data = Chains'($urandom);
    end

    $display("seq_order_tb: %0d checks, errors plain forward=%0d plain reverse=%0d", checks,
             errors[0], errors[1]);
    $display("seq_order_tb: errors reset forward=%0d reset reverse=%0d", errors[2], errors[3]);
    total = 0;
    for (int chain = 0; chain < Chains; chain++) total += errors[chain];
    if (total == 0) $display("PASS seq_order_tb");
    else $display("FAIL seq_order_tb");
    $finish;
  end

endmodule

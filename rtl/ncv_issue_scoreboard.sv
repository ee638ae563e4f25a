// ============================================================================
// ncv_issue_scoreboard.sv
// Beat scoreboard and issued bits
// ============================================================================

module ncv_issue_scoreboard
  import ncv_pkg::*;
  import ncv_issue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      [NumPhysRegs-1:0] alloc_i,
    input vrf_wb_t   [   NumBanks-1:0] wb_i,
    input preg_vec_t                   issued_set_i,

    output preg_vec_t written0_o,
    output preg_vec_t written1_o,
    output preg_vec_t stored0_o,
    output preg_vec_t stored1_o,
    output preg_vec_t issued_o
);

  preg_vec_t written0_q;
  preg_vec_t written1_q;
  preg_vec_t issued_q;

  preg_vec_t wb_set0;
  preg_vec_t wb_set1;

  // --------------------------------------------------------------------------
  // Write-back decode
  // --------------------------------------------------------------------------

  // A broadcast counts in its own cycle because the VRF write bypass serves
  // a read granted in the cycle of the write. The queues and the read
  // streams take the stored bits and compare the broadcast themselves.
  always_comb begin
    wb_set0 = '0;
    wb_set1 = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (wb_i[bank].valid) begin
        if (wb_i[bank].beat) wb_set1[wb_i[bank].preg] = 1'b1;
        else wb_set0[wb_i[bank].preg] = 1'b1;
      end
    end
  end

  assign written0_o = written0_q | wb_set0;
  assign written1_o = written1_q | wb_set1;
  assign stored0_o  = written0_q;
  assign stored1_o  = written1_q;
  assign issued_o   = issued_q;


  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  // Registers mapped at reset hold the cleared VRF contents, so every bit
  // starts set. Allocation wins over a broadcast of the same cycle, which
  // can only come from a discarded producer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written0_q <= '1;
      written1_q <= '1;
      issued_q   <= '1;

    end else begin
      written0_q <= (written0_q | wb_set0) & ~alloc_i;
      written1_q <= (written1_q | wb_set1) & ~alloc_i;
      issued_q   <= (issued_q | issued_set_i) & ~alloc_i;

    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);



  // Producers are selected only for registers that are allocated and live
  assert property ((issued_set_i & alloc_i) == '0)
  else $error("issued bit set for a register being allocated");

  // Two banks never broadcast the same beat
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_wb_bank
    assert property (wb_i[bank].valid |-> (bank == {wb_i[bank].preg[0], wb_i[bank].beat}))
    else $error("write-back broadcast on the wrong bank");
  end
`endif

endmodule

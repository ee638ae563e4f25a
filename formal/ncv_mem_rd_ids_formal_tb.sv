// ============================================================================
// ncv_mem_rd_ids_formal_tb.sv
// Random run of the read pool proof wrapper
// ============================================================================

module ncv_mem_rd_ids_formal_tb;
  import ncv_pkg::*;

  localparam int unsigned Cycles = 200_000;

  logic          clk;
  logic          rst_n;
  logic          axi_rst_n;
  logic          alloc_valid;
  logic    [1:0] alloc_row;
  rob_id_t       alloc_rob_id;
  logic          r_valid;
  logic    [1:0] r_id;
  logic          r_last;
  flush_t        flush;
  logic          epoch;

  ncv_mem_rd_ids_formal u_formal (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .axi_rst_ni    (axi_rst_n),
      .alloc_valid_i (alloc_valid),
      .alloc_row_i   (alloc_row),
      .alloc_rob_id_i(alloc_rob_id),
      .r_valid_i     (r_valid),
      .r_id_i        (r_id),
      .r_last_i      (r_last),
      .flush_i       (flush),
      .epoch_i       (epoch)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  // Inputs change on the falling edge and keep to the wrapper's assumptions
  int unsigned expiries;
  int unsigned late_responses;
  int unsigned unit_resets;

  initial begin
    expiries       = 0;
    late_responses = 0;
    unit_resets    = 0;
    rst_n          = 1'b0;
    axi_rst_n      = 1'b0;
    alloc_valid    = 1'b0;
    alloc_row      = '0;
    alloc_rob_id   = '0;
    r_valid        = 1'b0;
    r_id           = '0;
    r_last         = 1'b0;
    flush          = '0;
    epoch          = 1'b0;

    repeat (2) @(negedge clk);
    rst_n     = 1'b1;
    axi_rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // Unit reset for one cycle, only while no read is outstanding
      if (!rst_n) begin
        rst_n = 1'b1;
      end else if ($urandom_range(
              0, 999
          ) == 0 && !(|(u_formal.ref_busy | u_formal.ref_draining))) begin
        rst_n = 1'b0;
        unit_resets++;
      end

      alloc_valid  = rst_n && $urandom_range(0, 3) == 0 && u_formal.alloc_ready;
      alloc_row    = 2'($urandom);
      alloc_rob_id = rob_id_t'($urandom);

      // The reset lasts one cycle, in which a beat taken just before it
      // may still arrive
      r_valid      = $urandom_range(0, 2) == 0 && !u_formal.hold_past_q;
      r_id         = 2'($urandom);
      r_last       = $urandom_range(0, 2) == 0;

      flush        = '0;
      if ($urandom_range(0, 15) == 0) begin
        flush.valid  = 1'b1;
        flush.all    = $urandom_range(0, 3) == 0;
        flush.rob_id = rob_id_t'($urandom);
      end

      epoch = $urandom_range(0, 7) == 0;

      #1;
      expiries += int'(u_formal.expire_valid);
      late_responses += int'(u_formal.late);
    end

    // A run that never reaches expiry, a late response or a unit reset
    // has not exercised the quarantine checks
    $display("read pool: %0d expiries, %0d late responses, %0d unit resets", expiries,
             late_responses, unit_resets);
    if (expiries == 0 || late_responses == 0 || unit_resets == 0) begin
      $fatal(1, "read pool run did not reach quarantine");
    end
    $finish;
  end

endmodule

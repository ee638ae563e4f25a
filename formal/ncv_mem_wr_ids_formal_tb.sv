// ============================================================================
// ncv_mem_wr_ids_formal_tb.sv
// Random run of the write pool proof wrapper
// ============================================================================

module ncv_mem_wr_ids_formal_tb;

  localparam int unsigned Cycles = 200_000;

  logic       clk;
  logic       rst_n;
  logic       axi_rst_n;
  logic       req_valid;
  logic       req_region;
  logic [1:0] req_mask;
  logic       issue;
  logic       w_done;
  logic       w_done_id;
  logic       b_valid;
  logic       b_id;
  logic [1:0] b_resp;
  logic       epoch;

  ncv_mem_wr_ids_formal u_formal (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .axi_rst_ni  (axi_rst_n),
      .req_valid_i (req_valid),
      .req_region_i(req_region),
      .req_mask_i  (req_mask),
      .issue_i     (issue),
      .w_done_i    (w_done),
      .w_done_id_i (w_done_id),
      .b_valid_i   (b_valid),
      .b_id_i      (b_id),
      .b_resp_i    (b_resp),
      .epoch_i     (epoch)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  // Inputs change on the falling edge and keep to the wrapper's assumptions
  int unsigned timeouts;
  int unsigned late_responses;
  int unsigned chained;
  int unsigned unit_resets;
  int unsigned idle_cycles;
  logic        reset_wanted;

  initial begin
    timeouts       = 0;
    late_responses = 0;
    chained        = 0;
    unit_resets    = 0;
    idle_cycles    = 0;
    reset_wanted   = 1'b0;
    rst_n          = 1'b0;
    axi_rst_n      = 1'b0;
    req_valid      = 1'b0;
    req_region     = 1'b0;
    req_mask       = '0;
    issue          = 1'b0;
    w_done         = 1'b0;
    w_done_id      = 1'b0;
    b_valid        = 1'b0;
    b_id           = 1'b0;
    b_resp         = '0;
    epoch          = 1'b0;

    repeat (2) @(negedge clk);
    rst_n     = 1'b1;
    axi_rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // Unit reset after two idle cycles without an issue
      if (!rst_n) begin
        rst_n        = 1'b1;
        reset_wanted = 1'b0;
        idle_cycles  = 0;
      end else if (reset_wanted) begin
        idle_cycles = u_formal.idle ? idle_cycles + 1 : 0;
        if (idle_cycles >= 2) begin
          rst_n = 1'b0;
          unit_resets++;
        end
      end else if ($urandom_range(0, 1999) == 0) begin
        reset_wanted = 1'b1;
      end

      // B after its W, or now and then on an AWID with nothing outstanding.
      // The reset lasts one cycle, in which a B taken just before it may
      // still arrive.
      b_id = 1'($urandom);
      b_resp = 2'($urandom);
      b_valid = !u_formal.hold_past_q && $urandom_range(0, 3) == 0 &&
          (u_formal.bus_w_q[b_id] != '0 ||
           (u_formal.bus_aw_q[b_id] == '0 && $urandom_range(0, 9) == 0));

      w_done_id = 1'($urandom);
      w_done = rst_n && $urandom_range(0, 2) == 0 &&
          u_formal.bus_aw_q[w_done_id] != u_formal.bus_w_q[w_done_id];

      req_valid = $urandom_range(0, 1) == 0;
      req_region = 1'($urandom);
      req_mask = 2'($urandom);
      epoch = $urandom_range(0, 7) == 0;

      // req_ok follows B through the expiry precedence, so it is read last
      #1;
      issue = rst_n && !reset_wanted && req_valid && u_formal.req_ok && $urandom_range(0, 1) == 0;

      #1;
      timeouts += int'(u_formal.timeout);
      late_responses += int'(u_formal.late);
      chained += int'(issue && u_formal.overlaps);
    end

    $display("write pool: %0d time-outs, %0d late responses, %0d chained, %0d unit resets",
             timeouts, late_responses, chained, unit_resets);
    if (timeouts == 0 || late_responses == 0 || chained == 0 || unit_resets == 0) begin
      $fatal(1, "write pool run did not reach quarantine or chaining");
    end
    $finish;
  end

endmodule

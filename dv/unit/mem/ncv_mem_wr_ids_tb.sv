// ============================================================================
// ncv_mem_wr_ids_tb.sv
// Write ID pool directed tests
// ============================================================================

module ncv_mem_wr_ids_tb;
  import ncv_pkg::*;

  localparam int unsigned NumIds = NumWriteIds;
  localparam int unsigned IdW = $clog2(NumIds);
  localparam int unsigned RegionW = PaddrW - 7;
  localparam int unsigned CountW = $clog2(NumIds + 1);
  localparam int unsigned PrescaleW = 4;
  localparam int unsigned Limit = 8;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  logic               clk;
  logic               rst_n;
  logic               axi_rst_n;
  logic               req_valid;
  logic [RegionW-1:0] req_region;
  logic [      127:0] req_mask;
  logic [ PaddrW-1:0] req_addr;
  logic               req_ok;
  logic [    IdW-1:0] req_id;
  logic               issue;
  logic               w_done;
  logic [    IdW-1:0] w_done_id;
  logic               b_valid;
  logic [    IdW-1:0] b_id;
  logic [        1:0] b_resp;
  logic               epoch;
  logic               b_err;
  logic               late;
  logic               unexpected;
  logic               timeout;
  logic [    IdW-1:0] event_id;
  logic [ PaddrW-1:0] event_addr;
  logic               b_hold;
  logic [ CountW-1:0] quarantined;
  logic               idle;

  ncv_mem_wdog #(
      .PrescaleW(PrescaleW)
  ) u_wdog (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .wdog_limit_i(WdogLimitW'(Limit)),
      .epoch_o     (epoch)
  );

  ncv_mem_wr_ids dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .axi_rst_ni   (axi_rst_n),
      .req_valid_i  (req_valid),
      .req_region_i (req_region),
      .req_mask_i   (req_mask),
      .req_addr_i   (req_addr),
      .req_ok_o     (req_ok),
      .req_id_o     (req_id),
      .issue_i      (issue),
      .w_done_i     (w_done),
      .w_done_id_i  (w_done_id),
      .b_valid_i    (b_valid),
      .b_id_i       (b_id),
      .b_resp_i     (b_resp),
      .epoch_i      (epoch),
      .b_err_o      (b_err),
      .late_o       (late),
      .unexpected_o (unexpected),
      .timeout_o    (timeout),
      .event_id_o   (event_id),
      .event_addr_o (event_addr),
      .b_hold_o     (b_hold),
      .quarantined_o(quarantined),
      .idle_o       (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  int unsigned errors;
  int unsigned checks;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  task automatic idle_inputs();
    req_valid  = 1'b0;
    req_region = '0;
    req_mask   = '0;
    req_addr   = '0;
    issue      = 1'b0;
    w_done     = 1'b0;
    w_done_id  = '0;
    b_valid    = 1'b0;
    b_id       = '0;
    b_resp     = AxiRespOkay;
  endtask

  task automatic step();
    #4;
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  // Byte range [offset, offset + bytes) of the 128-byte region at addr
  function automatic logic [127:0] strobes(input int unsigned offset, input int unsigned bytes);
    logic [127:0] mask = '0;
    for (int unsigned b = offset; b < offset + bytes; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  // Offers a write and returns whether it may go and on which ID. With
  // send set it is sent, W included, when it may go.
  task automatic offer(input logic [PaddrW-1:0] addr, input int unsigned offset,
                       input int unsigned bytes, input bit send, output bit ok,
                       output int unsigned id);
    req_valid  = 1'b1;
    req_region = addr[PaddrW-1:7];
    req_mask   = strobes(offset, bytes);
    req_addr   = addr + PaddrW'(offset);
    #3;
    ok = req_ok;
    id = int'(req_id);
    issue = send && ok;
    step();
    if (send && ok) begin
      w_done    = 1'b1;
      w_done_id = IdW'(id);
      step();
    end
  endtask

  task automatic respond(input logic [IdW-1:0] id, input logic [1:0] resp);
    b_valid = 1'b1;
    b_id    = id;
    b_resp  = resp;
    #3;
    step();
  endtask

  task automatic unit_reset(input bit with_interconnect);
    #1;
    rst_n = 1'b0;
    if (with_interconnect) axi_rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n     = 1'b1;
    axi_rst_n = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------

  localparam logic [PaddrW-1:0] Base = PaddrW'('h1_0000);

  bit          ok;
  int unsigned id_a;
  int unsigned id_b;
  int unsigned id_c;

  // Adjacent stores sharing a block chain on one AWID
  task automatic case_chain_same_id();
    offer(Base, 0, 32, 1'b1, ok, id_a);
    check(ok, "first write gets an ID");
    offer(Base, 16, 32, 1'b1, ok, id_b);
    check(ok && id_b == id_a, "overlapping write chained on the same AWID");
    offer(Base, 64, 32, 1'b1, ok, id_c);
    check(ok && id_c != id_a, "disjoint write takes a new AWID");
    respond(IdW'(id_a), AxiRespOkay);
    check(!idle, "pool busy with writes outstanding");
    respond(IdW'(id_c), AxiRespOkay);
    respond(IdW'(id_a), AxiRespOkay);
    #3;
    check(idle && quarantined == 0, "pool idle after every B");
    step();
  endtask

  // Counterexample "chaining on one of two overlapping AWIDs" of store_order.m
  task automatic case_two_ids_hold();
    offer(Base, 0, 32, 1'b1, ok, id_a);
    offer(Base, 32, 32, 1'b1, ok, id_b);
    check(ok && id_a != id_b, "two disjoint writes on two AWIDs");
    offer(Base, 16, 32, 1'b0, ok, id_c);
    check(!ok, "write over two AWIDs is held");
    respond(IdW'(id_b), AxiRespOkay);
    offer(Base, 16, 32, 1'b1, ok, id_c);
    check(ok && id_c == id_a, "held write goes on the one remaining AWID");
    respond(IdW'(id_a), AxiRespOkay);
    respond(IdW'(id_a), AxiRespOkay);
  endtask

  task automatic case_write_error();
    offer(Base, 96, 8, 1'b1, ok, id_a);
    b_valid = 1'b1;
    b_id    = IdW'(id_a);
    b_resp  = AxiRespSlverr;
    #3;
    check(b_err && event_addr == Base + PaddrW'(96), "SLVERR reported with the write's address");
    step();
  endtask

  // A write that times out is logged and quarantined until its late B. The
  // quarantine survives a unit-only reset.
  task automatic case_timeout_quarantine();
    int unsigned waited;
    offer(Base + PaddrW'('h80), 0, 32, 1'b1, ok, id_a);
    offer(Base + PaddrW'('h80), 8, 8, 1'b1, ok, id_b);
    check(id_a == id_b, "chained pair on one AWID");
    waited = 0;
    while (waited < 2 * Limit * (1 << PrescaleW) + 4) begin
      #3;
      if (timeout) break;
      step();
      waited++;
    end
    check(timeout && int'(event_id) == int'(id_a), "write watchdog expired");
    check(event_addr == Base + PaddrW'('h80), "time-out names the oldest write");
    step();
    #3;
    check(quarantined == 1 && idle, "ID quarantined and memory idle high");
    offer(Base + PaddrW'('h80), 0, 8, 1'b0, ok, id_c);
    check(ok && id_c != id_a, "timed-out write no longer holds or chains");
    unit_reset(1'b0);
    #3;
    check(quarantined == 1, "quarantine kept across a unit-only reset");
    check(int'(req_id) != int'(id_a), "quarantined AWID not offered");
    step();
    b_valid = 1'b1;
    b_id    = IdW'(id_a);
    #3;
    check(late && !unexpected, "first late B counted");
    step();
    #3;
    check(quarantined == 1, "ID held until its second late B");
    step();
    respond(IdW'(id_a), AxiRespOkay);
    #3;
    check(quarantined == 0, "ID returned after both late responses");
    step();
  endtask

  task automatic case_stray();
    b_valid = 1'b1;
    b_id    = IdW'(NumIds - 1);
    #3;
    check(unexpected && !late && !b_err, "B on a free ID counted as unexpected");
    step();
    #3;
    check(idle && quarantined == 0, "stray B changes nothing");
    step();
  endtask

  // A B response on another ID in every cycle. The bench stands for the
  // write engine, which takes B only while BREADY is high and hands it to the
  // pool one cycle later. Every cycle offers a write to one region, so the
  // stream chains on a single ID and its W burst follows a cycle later.
  task automatic case_timeout_under_b_stream(input int unsigned count);
    int unsigned           left       [$];
    int unsigned           timed_out  [$];
    int unsigned           on_bus     [$];
    int unsigned           w_next     [$];
    bit                    b_next;
    logic        [IdW-1:0] b_next_id;
    int unsigned           cycle;
    int unsigned           hold_start;
    int unsigned           b_taken;
    int unsigned           b_held;
    bit                    hold_seen;

    // Writes left to time out, the last on the highest ID
    for (int unsigned n = 0; n < count; n++) begin
      offer(Base + PaddrW'('h10_0000 + 'h80 * n), 0, 32, 1'b1, ok, id_a);
      check(ok, "write to time out gets an ID");
      left.push_back(id_a);
    end
    timed_out  = left;

    b_next     = 1'b0;
    b_next_id  = 0;
    b_taken    = 0;
    b_held     = 0;
    hold_seen  = 1'b0;
    hold_start = 0;
    cycle      = 0;
    while (left.size() != 0 && cycle < 4 * Limit * (1 << PrescaleW)) begin
      b_valid    = b_next;
      b_id       = b_next_id;
      w_done     = w_next.size() != 0;
      w_done_id  = w_next.size() != 0 ? IdW'(w_next[0]) : '0;
      req_valid  = 1'b1;
      req_region = RegionW'('h400);
      req_mask   = strobes(0, 32);
      req_addr   = {req_region, 7'd0};
      #3;

      // Hold length and the reports it waits for
      if (b_hold) begin
        if (!hold_seen) hold_start = cycle;
        hold_seen = 1'b1;
        check(cycle - hold_start <= NumIds, $sformatf(
              "BREADY held for %0d cycles", cycle - hold_start + 1));
      end else begin
        hold_seen = 1'b0;
      end
      if (timeout) begin
        int found[$];
        found = left.find_first_index(x) with (x == int'(event_id));
        check(found.size() == 1, $sformatf("time-out of ID %0d expected", event_id));
        check(b_hold && cycle - hold_start <= NumIds, $sformatf(
              "time-out of ID %0d reported %0d cycles into the hold", event_id, cycle - hold_start
              ));
        if (found.size() == 1) left.delete(found[0]);
      end

      // Bus side, decided before the edge
      issue = req_ok;
      if (w_next.size() != 0) on_bus.push_back(w_next.pop_front());
      if (issue) w_next.push_back(int'(req_id));
      b_next = 1'b0;
      if (on_bus.size() != 0) begin
        if (b_hold) begin
          b_held++;
        end else begin
          b_next    = 1'b1;
          b_next_id = IdW'(on_bus.pop_front());
          b_taken++;
        end
      end
      step();
      cycle++;
    end

    check(left.size() == 0, $sformatf(
          "%0d write time-outs not reported under B traffic", left.size()));
    check(b_taken > Limit * (1 << PrescaleW), $sformatf("only %0d B responses taken", b_taken));
    check(b_held != 0, "no B response was held back");
    $display("b stream: %0d writes timed out, %0d cycles, %0d B taken, %0d held", count, cycle,
             b_taken, b_held);

    // Stream drained, then one late response per timed-out write
    b_valid = b_next;
    b_id    = b_next_id;
    step();
    while (w_next.size() != 0) begin
      w_done    = 1'b1;
      w_done_id = IdW'(w_next[0]);
      on_bus.push_back(w_next.pop_front());
      step();
    end
    while (on_bus.size() != 0) respond(IdW'(on_bus.pop_front()), AxiRespOkay);
    foreach (timed_out[i]) respond(IdW'(timed_out[i]), AxiRespOkay);
    #3;
    check(idle && quarantined == 0, "pool idle and nothing quarantined after the late responses");
    step();
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    errors = 0;
    checks = 0;
    idle_inputs();
    rst_n     = 1'b0;
    axi_rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n     = 1'b1;
    axi_rst_n = 1'b1;

    case_chain_same_id();
    case_two_ids_hold();
    case_write_error();
    case_timeout_quarantine();
    case_stray();
    case_timeout_under_b_stream(1);
    case_timeout_under_b_stream(12);

    if (errors == 0 && checks > 0) begin
      $display("PASS ncv_mem_wr_ids: %0d checks", checks);
    end else begin
      $display("FAIL ncv_mem_wr_ids: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  initial begin
    #2_000_000;
    $display("FAIL ncv_mem_wr_ids: testbench watchdog");
    $finish;
  end

endmodule

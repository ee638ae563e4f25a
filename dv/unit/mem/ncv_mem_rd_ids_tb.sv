// ============================================================================
// ncv_mem_rd_ids_tb.sv
// Read ID pool directed and random tests
// ============================================================================

module ncv_mem_rd_ids_tb;
  import ncv_pkg::*;

  localparam int unsigned NumIds = NumReadIds;
  localparam int unsigned RowW = 6;
  localparam int unsigned IdW = $clog2(NumIds);
  localparam int unsigned CountW = $clog2(NumIds + 1);
  localparam int unsigned PrescaleW = 4;
  localparam int unsigned Burst = 4;
  localparam int unsigned Seed = 32'h5eed_0001;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  logic                     clk;
  logic                     rst_n;
  logic                     axi_rst_n;
  logic                     alloc_valid;
  logic                     alloc_ready;
  logic    [       IdW-1:0] alloc_id;
  logic    [      RowW-1:0] alloc_row;
  rob_id_t                  alloc_rob_id;
  logic                     r_valid;
  logic    [       IdW-1:0] r_id;
  logic                     r_last;
  logic                     deliver_valid;
  logic    [      RowW-1:0] deliver_row;
  logic                     late;
  logic                     unexpected;
  logic    [       IdW-1:0] drop_id;
  logic                     expire_valid;
  logic    [       IdW-1:0] expire_id;
  logic    [      RowW-1:0] expire_row;
  logic    [      RowW-1:0] expire_next;
  rob_id_t                  expire_rob_id;
  flush_t                   flush;
  logic    [WdogLimitW-1:0] wdog_limit;
  logic                     r_hold;
  logic    [    CountW-1:0] quarantined;
  logic                     idle;

  logic                     epoch;

  ncv_mem_wdog #(
      .PrescaleW(PrescaleW)
  ) u_wdog (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .wdog_limit_i(wdog_limit),
      .epoch_o     (epoch)
  );

  ncv_mem_rd_ids #(
      .NumIds(NumIds),
      .RowW  (RowW)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .axi_rst_ni     (axi_rst_n),
      .alloc_valid_i  (alloc_valid),
      .alloc_ready_o  (alloc_ready),
      .alloc_id_o     (alloc_id),
      .alloc_row_i    (alloc_row),
      .alloc_rob_id_i (alloc_rob_id),
      .r_valid_i      (r_valid),
      .r_id_i         (r_id),
      .r_last_i       (r_last),
      .deliver_valid_o(deliver_valid),
      .deliver_row_o  (deliver_row),
      .late_o         (late),
      .unexpected_o   (unexpected),
      .drop_id_o      (drop_id),
      .expire_valid_o (expire_valid),
      .expire_id_o    (expire_id),
      .expire_row_o   (expire_row),
      .expire_next_o  (expire_next),
      .expire_rob_id_o(expire_rob_id),
      .flush_i        (flush),
      .epoch_i        (epoch),
      .r_hold_o       (r_hold),
      .quarantined_o  (quarantined),
      .idle_o         (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Reference pool
  // --------------------------------------------------------------------------

  // Written from the interface specification: free, busy, draining and
  // quarantined IDs, RLAST ends a transaction, a kill drains.
  typedef enum int {
    RefFree,
    RefBusy,
    RefDraining,
    RefQuarantined
  } ref_state_e;

  ref_state_e  ref_state[NumIds];
  int unsigned ref_row  [NumIds];
  int unsigned ref_beat [NumIds];
  rob_id_t     ref_rob  [NumIds];
  int unsigned errors;
  int unsigned checks;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  function automatic int unsigned ref_quarantined();
    int unsigned count = 0;
    foreach (ref_state[i]) if (ref_state[i] == RefQuarantined) count++;
    return count;
  endfunction

  function automatic int ref_lowest_free();
    foreach (ref_state[i]) if (ref_state[i] == RefFree) return i;
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------

  task automatic idle_inputs();
    alloc_valid  = 1'b0;
    alloc_row    = '0;
    alloc_rob_id = '0;
    r_valid      = 1'b0;
    r_id         = '0;
    r_last       = 1'b0;
    flush        = '0;
  endtask

  // Drive in the low phase, sample just before the rising edge
  task automatic step();
    #4;
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  task automatic unit_reset(input bit with_interconnect);
    #1;
    rst_n = 1'b0;
    if (with_interconnect) axi_rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n     = 1'b1;
    axi_rst_n = 1'b1;
    foreach (ref_state[i]) begin
      if (with_interconnect || ref_state[i] != RefQuarantined) ref_state[i] = RefFree;
    end
  endtask

  task automatic alloc(input int unsigned row, input rob_id_t rob, output int unsigned id);
    int expected;
    expected     = ref_lowest_free();
    alloc_valid  = 1'b1;
    alloc_row    = RowW'(row);
    alloc_rob_id = rob;
    #3;
    check(expected >= 0 && alloc_ready, "allocation with a free ID");
    check(int'(alloc_id) == expected, $sformatf("lowest free ID %0d, got %0d", expected, alloc_id));
    id            = int'(alloc_id);
    ref_state[id] = RefBusy;
    ref_row[id]   = row;
    ref_beat[id]  = 0;
    ref_rob[id]   = rob;
    step();
  endtask

  // One R beat, checked against the reference pool in its cycle
  task automatic r_beat(input int unsigned id, input bit last);
    r_valid = 1'b1;
    r_id    = IdW'(id);
    r_last  = last;
    #3;
    case (ref_state[id])
      RefBusy: begin
        check(deliver_valid, $sformatf("beat on busy ID %0d delivered", id));
        check(int'(deliver_row) == int'((ref_row[id] + ref_beat[id]) % 64), $sformatf(
              "beat on ID %0d to row %0d, got %0d", id, ref_row[id] + ref_beat[id], deliver_row));
        check(!late && !unexpected, "busy beat counted as dropped");
        ref_beat[id]++;
      end
      RefDraining: begin
        check(!deliver_valid && !late && !unexpected, $sformatf(
              "beat on draining ID %0d dropped quietly", id));
      end
      RefQuarantined: begin
        check(!deliver_valid, "beat on quarantined ID dropped");
        check(late == last, "late response counted at RLAST");
      end
      default: begin
        check(!deliver_valid && unexpected && !late, $sformatf(
              "beat on free ID %0d counted as unexpected", id));
        check(int'(drop_id) == int'(id), "dropped beat names its ID");
      end
    endcase
    if (last) ref_state[id] = RefFree;
    step();
  endtask

  task automatic kill(input rob_id_t from, input bit all);
    flush.valid  = 1'b1;
    flush.all    = all;
    flush.rob_id = from;
    #3;
    foreach (ref_state[i]) begin
      if (ref_state[i] == RefBusy && (all || !rob_older(ref_rob[i], from)))
        ref_state[i] = RefDraining;
    end
    step();
  endtask

  task automatic check_pool(input string where);
    check(int'(quarantined) == int'(ref_quarantined()), $sformatf(
          "%s: %0d quarantined, reference %0d", where, quarantined, ref_quarantined()));
    check(alloc_ready == (ref_lowest_free() >= 0), $sformatf("%s: pool ready", where));
    if (ref_lowest_free() >= 0) begin
      check(int'(alloc_id) == ref_lowest_free(), $sformatf(
            "%s: next ID %0d, got %0d", where, ref_lowest_free(), alloc_id));
    end
  endtask

  // Runs until the watchdog reports an expiry or the limit passes. Returns
  // the cycles waited. Every expiry seen is applied to the reference.
  task automatic wait_expiry(input int unsigned max_cycles, input int unsigned want_id,
                             output int unsigned waited);
    waited = 0;
    while (waited < max_cycles) begin
      #3;
      if (expire_valid) begin
        check(ref_state[expire_id] == RefBusy, "expiry reported for a busy ID");
        check(int'(expire_row) == int'(ref_row[expire_id]), "expiry names the ID's row");
        check(int'(expire_next) == int'((ref_row[expire_id] + ref_beat[expire_id]) % 64),
              "expiry names the ID's next row");
        check(expire_rob_id == ref_rob[expire_id], "expiry names the owner");
        ref_state[expire_id] = RefQuarantined;
        if (int'(expire_id) == int'(want_id)) begin
          step();
          return;
        end
      end
      step();
      waited++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------

  int unsigned id_a;
  int unsigned id_b;
  int unsigned waited;
  int unsigned limit_cycles;

  task automatic case_basic();
    alloc(8, 6'd1, id_a);
    alloc(12, 6'd2, id_b);
    check(!idle, "busy IDs keep the pool from idle");
    r_beat(id_b, 1'b0);
    r_beat(id_a, 1'b0);
    r_beat(id_b, 1'b1);
    r_beat(id_a, 1'b0);
    r_beat(id_a, 1'b1);
    check(idle, "pool idle after every RLAST");
    check_pool("basic");
  endtask

  // A killed load's ID drains and returns only with its RLAST
  task automatic case_kill_drain();
    alloc(0, 6'd4, id_a);
    alloc(4, 6'd5, id_b);
    kill(6'd5, 1'b0);
    check_pool("after kill");
    check(!idle, "draining ID keeps the pool from idle");
    r_beat(id_b, 1'b0);
    r_beat(id_a, 1'b1);
    r_beat(id_b, 1'b1);
    check_pool("after drain");
  endtask

  // Counterexample "unit reset clears quarantine" of the axi_ids model. One
  // beat arrives first, so the expiry names the row after it as next.
  task automatic case_quarantine_survives_unit_reset();
    alloc(16, 6'd7, id_a);
    r_beat(id_a, 1'b0);
    wait_expiry(limit_cycles, id_a, waited);
    check(waited < limit_cycles, "watchdog expired the read");
    check(waited >= limit_cycles / 2 - 2, $sformatf(
          "expiry after at least one limit, %0d cycles", waited));
    check_pool("after expiry");
    check(idle, "quarantined ID does not hold memory idle low");
    unit_reset(1'b0);
    check_pool("after unit reset");
    alloc(20, 6'd8, id_b);
    check(id_b != id_a, "quarantined ID not reused after a unit reset");
    r_beat(id_a, 1'b0);
    r_beat(id_a, 1'b1);
    check_pool("after late response");
    r_beat(id_b, 1'b1);
  endtask

  // Draining IDs are aged too, so a lost response does not leak the ID
  task automatic case_drain_expiry();
    alloc(24, 6'd9, id_a);
    kill(6'd9, 1'b1);
    for (int unsigned cycle = 0; cycle < limit_cycles; cycle++) begin
      #3;
      check(!expire_valid, "draining ID expires without a load fault");
      step();
    end
    ref_state[id_a] = RefQuarantined;
    check_pool("draining ID expired");
    r_beat(id_a, 1'b1);
  endtask

  task automatic case_stray_response();
    r_beat(NumIds - 1, 1'b1);
    check_pool("after stray");
  endtask

  task automatic case_interconnect_reset();
    alloc(28, 6'd10, id_a);
    wait_expiry(limit_cycles, id_a, waited);
    check_pool("before interconnect reset");
    unit_reset(1'b1);
    check_pool("after interconnect reset");
  endtask

  task automatic case_pool_exhausted();
    int unsigned ids[NumIds];
    for (int unsigned i = 0; i < NumIds; i++) alloc(i % 64, 6'(i % 32), ids[i]);
    #3;
    check(!alloc_ready, "pool empty after 48 reads");
    step();
    r_beat(ids[17], 1'b1);
    #3;
    check(alloc_ready && int'(alloc_id) == int'(ids[17]), "freed ID is the only free one");
    step();
    for (int unsigned i = 0; i < NumIds; i++) if (i != 17) r_beat(ids[i], 1'b1);
    check_pool("after exhaustion");
  endtask

  // An R beat on another ID in every cycle. The bench registers the R
  // channel as the read engine may, so a beat taken in the last cycle before
  // the hold still reaches the pool in its first cycle. Two stream reads of
  // four beats each follow one another on their own IDs.
  task automatic case_expiry_under_beats(input int unsigned count);
    int unsigned           left        [     $];
    int unsigned           stream      [     $];
    int unsigned           beats_sent  [NumIds];
    bit                    r_next;
    logic        [IdW-1:0] r_next_id;
    bit                    r_next_last;
    int unsigned           cycle;
    int unsigned           hold_start;
    int unsigned           r_taken;
    int unsigned           r_held;
    bit                    hold_seen;
    int                    fresh;

    // Reads left to time out, the last on the highest ID
    for (int unsigned n = 0; n < count; n++) begin
      alloc(n % 64, 6'(n % 32), id_a);
      left.push_back(id_a);
    end

    r_next      = 1'b0;
    r_next_id   = '0;
    r_next_last = 1'b0;
    r_taken     = 0;
    r_held      = 0;
    hold_seen   = 1'b0;
    hold_start  = 0;
    cycle       = 0;
    while (left.size() != 0 && cycle < 4 * 8 * (1 << PrescaleW)) begin
      r_valid = r_next;
      r_id    = r_next_id;
      r_last  = r_next_last;
      fresh   = stream.size() < 2 ? ref_lowest_free() : -1;
      if (fresh >= 0) begin
        alloc_valid  = 1'b1;
        alloc_row    = RowW'(32);
        alloc_rob_id = 6'd40;
      end
      #3;

      // A beat reaching the pool belongs to a stream read
      if (r_valid) begin
        check(deliver_valid && int'(deliver_row) == int'(ref_row[r_id] + ref_beat[r_id]), $sformatf(
              "stream beat on ID %0d delivered to its row", r_id));
        ref_beat[r_id]++;
        if (r_last) ref_state[r_id] = RefFree;
      end

      if (r_hold) begin
        if (!hold_seen) hold_start = cycle;
        hold_seen = 1'b1;
        check(cycle - hold_start <= NumIds, $sformatf(
              "RREADY held for %0d cycles", cycle - hold_start + 1));
      end else begin
        hold_seen = 1'b0;
      end
      if (expire_valid) begin
        int found[$];
        found = left.find_first_index(x) with (x == int'(expire_id));
        check(found.size() == 1, $sformatf("expiry of ID %0d expected", expire_id));
        check(r_hold && cycle - hold_start < NumIds, $sformatf(
              "expiry of ID %0d reported %0d cycles into the hold", expire_id, cycle - hold_start));
        ref_state[expire_id] = RefQuarantined;
        if (found.size() == 1) left.delete(found[0]);
      end

      if (fresh >= 0) begin
        check(alloc_ready && int'(alloc_id) == fresh, "stream read takes the lowest free ID");
        ref_state[fresh]  = RefBusy;
        ref_row[fresh]    = 32;
        ref_beat[fresh]   = 0;
        ref_rob[fresh]    = 6'd40;
        beats_sent[fresh] = 0;
      end

      // Bus side, decided before the edge
      r_next = 1'b0;
      if (stream.size() != 0) begin
        if (r_hold) begin
          r_held++;
        end else begin
          r_next      = 1'b1;
          r_next_id   = IdW'(stream[0]);
          r_next_last = beats_sent[stream[0]] == Burst - 1;
          beats_sent[stream[0]]++;
          r_taken++;
          if (r_next_last) void'(stream.pop_front());
        end
      end
      if (fresh >= 0) stream.push_back(fresh);
      step();
      cycle++;
    end

    check(left.size() == 0, $sformatf("%0d read expiries not reported under R traffic", left.size()
          ));
    check(r_taken > 8 * (1 << PrescaleW), $sformatf("only %0d R beats taken", r_taken));
    check(r_held != 0, "no R beat was held back");
    $display("r stream: %0d reads expired, %0d cycles, %0d beats taken, %0d held", count, cycle,
             r_taken, r_held);

    // Stream finished, then the late responses
    r_valid = r_next;
    r_id    = r_next_id;
    r_last  = r_next_last;
    #3;
    if (r_valid) ref_beat[r_id]++;
    if (r_valid && r_last) ref_state[r_id] = RefFree;
    step();
    while (stream.size() != 0) begin
      r_beat(stream[0], beats_sent[stream[0]] == Burst - 1);
      beats_sent[stream[0]]++;
      if (beats_sent[stream[0]] == Burst) void'(stream.pop_front());
    end
    for (int unsigned i = 0; i < NumIds; i++) begin
      if (ref_state[i] == RefQuarantined) r_beat(i, 1'b1);
    end
    check_pool("after the expiries under R traffic");
    check(idle && quarantined == 0, "pool idle and nothing quarantined after the late beats");
  endtask

  // --------------------------------------------------------------------------
  // Random traffic
  // --------------------------------------------------------------------------

  // Reads, beats and kills in random order against the reference pool. The
  // watchdog limit is far beyond the run, so no expiry may appear.
  task automatic random_traffic(input int unsigned cycles);
    int unsigned id;
    int unsigned choice;
    int          pick;
    rob_id_t     rob;
    rob = '0;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      choice = $urandom_range(99);
      if (choice < 35 && ref_lowest_free() >= 0) begin
        alloc($urandom_range(63), rob, id);
        rob = rob + 1'b1;
      end else if (choice < 90) begin
        pick = -1;
        for (int unsigned tries = 0; tries < 8 && pick < 0; tries++) begin
          id = $urandom_range(NumIds - 1);
          if (ref_state[id] != RefFree) pick = int'(id);
        end
        if (pick >= 0) r_beat(pick, ref_beat[pick] == Burst - 1 || $urandom_range(3) == 0);
        else step();
      end else if (choice < 97) begin
        kill(rob - rob_id_t'($urandom_range(4)), 1'b0);
      end else begin
        r_beat($urandom_range(NumIds - 1), 1'b1);
      end
      check(!expire_valid, "no expiry within the limit");
      check_pool("random");
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    errors = 0;
    checks = 0;
    void'($urandom(Seed));
    idle_inputs();
    rst_n      = 1'b0;
    axi_rst_n  = 1'b0;
    wdog_limit = 16'd8;
    foreach (ref_state[i]) ref_state[i] = RefFree;
    limit_cycles = 2 * 8 * (1 << PrescaleW) + 4;
    repeat (3) @(posedge clk);
    #1;
    rst_n     = 1'b1;
    axi_rst_n = 1'b1;

    // An access in the first cycle after reset
    case_basic();
    case_kill_drain();
    case_quarantine_survives_unit_reset();
    case_drain_expiry();
    case_stray_response();
    case_interconnect_reset();
    case_pool_exhausted();
    case_expiry_under_beats(1);
    case_expiry_under_beats(NumIds - 2);

    wdog_limit = 16'hffff;
    unit_reset(1'b1);
    random_traffic(20000);

    if (errors == 0 && checks > 0) begin
      $display("PASS ncv_mem_rd_ids: %0d checks", checks);
    end else begin
      $display("FAIL ncv_mem_rd_ids: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  // Cycle watchdog of the testbench
  initial begin
    #20_000_000;
    $display("FAIL ncv_mem_rd_ids: testbench watchdog");
    $finish;
  end

endmodule

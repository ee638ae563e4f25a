// ============================================================================
// ncv_mem_wr_ids_formal.sv
// Two-ID write pool against the writes on the bus
// ============================================================================

// The reference takes rst_ni as a synchronous input beside its
// asynchronous axi_rst_ni, so the lint rule on mixed resets is off here
/* verilator lint_off SYNCASYNCNET */
module ncv_mem_wr_ids_formal
  import ncv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic axi_rst_ni,

    input logic       req_valid_i,
    input logic       req_region_i,
    input logic [1:0] req_mask_i,
    input logic       issue_i,
    input logic       w_done_i,
    input logic       w_done_id_i,
    input logic       b_valid_i,
    input logic       b_id_i,
    input logic [1:0] b_resp_i,
    input logic       epoch_i
);

  localparam int unsigned NumIds = 2;
  localparam int unsigned NumWrites = 4;
  localparam int unsigned RegionW = 1;
  localparam int unsigned MaskW = 2;
  localparam int unsigned IdW = $clog2(NumIds);
  localparam int unsigned SlotW = $clog2(NumWrites);
  localparam int unsigned CountW = $clog2(NumWrites + 1);
  localparam int unsigned BusCountW = CountW + 1;
  localparam int unsigned WaitW = 3;

  logic              req_ok;
  logic [   IdW-1:0] req_id;
  logic              b_err;
  logic              late;
  logic              unexpected;
  logic              timeout;
  logic [   IdW-1:0] event_id;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PaddrW-1:0] event_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              b_hold;
  logic [CountW-1:0] quarantined;
  logic              idle;

  ncv_mem_wr_ids #(
      .NumIds   (NumIds),
      .NumWrites(NumWrites),
      .RegionW  (RegionW),
      .MaskW    (MaskW)
  ) u_ids (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axi_rst_ni   (axi_rst_ni),
      .req_valid_i  (req_valid_i),
      .req_region_i (req_region_i),
      .req_mask_i   (req_mask_i),
      .req_addr_i   ('0),
      .req_ok_o     (req_ok),
      .req_id_o     (req_id),
      .issue_i      (issue_i),
      .w_done_i     (w_done_i),
      .w_done_id_i  (w_done_id_i),
      .b_valid_i    (b_valid_i),
      .b_id_i       (b_id_i),
      .b_resp_i     (b_resp_i),
      .epoch_i      (epoch_i),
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

  // --------------------------------------------------------------------------
  // Writes on the bus
  // --------------------------------------------------------------------------

  // Counted per AWID from AW, W and B alone. A unit reset leaves them,
  // because the interconnect keeps what it has accepted.
  logic [NumIds-1:0][BusCountW-1:0] bus_aw_q;
  logic [NumIds-1:0][BusCountW-1:0] bus_w_q;
  logic [NumIds-1:0]                bus_legal_b;
  logic [NumIds-1:0]                b_on;
  logic [NumIds-1:0]                issue_on;
  logic [NumIds-1:0]                w_on;

  always_comb begin
    for (int i = 0; i < NumIds; i++) begin
      b_on[i]        = b_valid_i && b_id_i == IdW'(i);
      issue_on[i]    = issue_i && req_id == IdW'(i);
      w_on[i]        = w_done_i && w_done_id_i == IdW'(i);
      bus_legal_b[i] = bus_w_q[i] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      bus_aw_q <= '0;
      bus_w_q  <= '0;
    end else begin
      for (int i = 0; i < NumIds; i++) begin
        bus_aw_q[i] <= bus_aw_q[i] + BusCountW'(issue_on[i])
                       - BusCountW'(b_on[i] && bus_legal_b[i]);
        bus_w_q[i] <= bus_w_q[i] + BusCountW'(w_on[i]) - BusCountW'(b_on[i] && bus_legal_b[i]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Watchdog reference
  // --------------------------------------------------------------------------

  logic [NumIds-1:0][      1:0] ref_epochs_q;
  logic [NumIds-1:0][WaitW-1:0] wait_q;
  logic [NumIds-1:0]            aged_out;
  logic [NumIds-1:0]            timed_out;
  logic [NumIds-1:0]            reported;

  always_comb begin
    for (int i = 0; i < NumIds; i++) begin
      aged_out[i]  = u_ids.busy_q[i] && ref_epochs_q[i] == 2'd2;
      timed_out[i] = aged_out[i] && !b_on[i];
      reported[i]  = timeout && event_id == IdW'(i);
    end
  end

  // The watchdog of an ID runs while one of its writes has sent its W burst,
  // and restarts on every B response and when an idle ID takes a write. The
  // wait of a timed-out ID counts every cycle, B responses included.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_epochs_q <= '0;
      wait_q       <= '0;
    end else begin
      for (int i = 0; i < NumIds; i++) begin
        if ((b_on[i] && u_ids.busy_q[i]) || (issue_on[i] && !u_ids.busy_q[i])) begin
          ref_epochs_q[i] <= '0;
        end else if (epoch_i && u_ids.busy_q[i] && bus_w_q[i] != '0 && ref_epochs_q[i] != 2'd2) begin
          ref_epochs_q[i] <= ref_epochs_q[i] + 2'd1;
        end

        if (!timed_out[i]) begin
          wait_q[i] <= '0;
        end else if (!reported[i] && wait_q[i] != '1) begin
          wait_q[i] <= wait_q[i] + WaitW'(1);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot order reference
  // --------------------------------------------------------------------------

  // earlier_q[s][t] is set when slot t was filled while slot s held a write
  // on the same ID
  logic [NumWrites-1:0][NumWrites-1:0] earlier_q;
  logic [    SlotW-1:0]                fill_slot;

  assign fill_slot = u_ids.free_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      earlier_q <= '0;
    end else if (issue_i) begin
      for (int s = 0; s < NumWrites; s++) begin
        earlier_q[fill_slot][s] <= 1'b0;
        earlier_q[s][fill_slot] <= u_ids.slot_valid_q[s] && u_ids.slot_id_q[s] == req_id
                                   && !(b_on[req_id] && u_ids.slot_order_q[s] == '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_past_q;
  logic axi_rst_past_q;
  logic idle_past_q;
  logic issue_past_q;
  logic hold_past_q;

  always_ff @(posedge clk_i) begin
    started_q      <= 1'b1;
    rst_past_q     <= rst_ni;
    axi_rst_past_q <= axi_rst_ni;
    idle_past_q    <= idle;
    issue_past_q   <= issue_i;
    hold_past_q    <= b_hold && rst_ni;
  end

  // Resets as for the read pool. W follows its AW, and B follows its W or
  // arrives on an AWID with nothing outstanding (a stray response). A B
  // taken at the port in the cycle before a unit reset reaches the pool in
  // its first cycle, and none comes later in the reset, which wr_entry.sby
  // proves for the write engine.
  assume property (@(posedge clk_i) started_q || (!rst_ni && !axi_rst_ni));
  assume property (@(posedge clk_i) axi_rst_ni || !rst_ni);
  assume property (@(posedge clk_i) rst_ni || !rst_past_q || !axi_rst_ni
                                    || (idle_past_q && !issue_past_q));
  assume property (@(posedge clk_i) rst_ni || (!issue_i && !w_done_i));
  assume property (@(posedge clk_i) rst_ni || rst_past_q || !b_valid_i);
  assume property (@(posedge clk_i) !issue_i || (req_valid_i && req_ok));
  assume property (@(posedge clk_i) !w_done_i || bus_aw_q[w_done_id_i] != bus_w_q[w_done_id_i]);
  assume property (@(posedge clk_i) !b_valid_i || bus_legal_b[b_id_i] || bus_aw_q[b_id_i] == '0);

`ifdef NCV_FORMAL_PROGRESS
  // The write engine registers B, so no response reaches the pool in the
  // cycle after BREADY was held (wr_entry.sby). Epochs are free.
  assume property (@(posedge clk_i) !b_valid_i || !hold_past_q);
`endif

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic [   NumIds-1:0]                one_state;
  logic [   NumIds-1:0]                free_when_clear;
  logic [   NumIds-1:0]                busy_accounted;
  logic [   NumIds-1:0]                quarantine_accounted;
  logic [   NumIds-1:0]                quarantine_kept;
  logic [   NumIds-1:0][   CountW-1:0] slots_on_id;
  logic [NumWrites-1:0][NumWrites-1:0] order_matches;
  logic [   NumIds-1:0]                quar_past_q;
  logic [   NumIds-1:0]                release_past_q;
  logic                                handed_out_free;
  logic                                chained;
  logic                                overlaps;
  logic                                expiry_legal;
  logic                                hold_matches;
  logic                                events_match;
  logic                                status_matches;

  always_ff @(posedge clk_i) begin
    quar_past_q <= u_ids.quar_q;
    for (int i = 0; i < NumIds; i++) begin
      release_past_q[i] <= b_on[i] && u_ids.held_q[i] == CountW'(1);
    end
  end

  always_comb begin
    slots_on_id = '0;
    for (int s = 0; s < NumWrites; s++) begin
      if (u_ids.slot_valid_q[s]) begin
        slots_on_id[u_ids.slot_id_q[s]] = slots_on_id[u_ids.slot_id_q[s]] + CountW'(1);
      end
    end

    for (int i = 0; i < NumIds; i++) begin
      one_state[i] = !(u_ids.busy_q[i] && u_ids.quar_q[i])
                     && u_ids.busy_q[i] == (u_ids.count_q[i] != '0);
      free_when_clear[i] = (u_ids.busy_q[i] || u_ids.quar_q[i]) == (bus_aw_q[i] != '0);
      busy_accounted[i]       = !u_ids.busy_q[i]
                                || (BusCountW'(u_ids.count_q[i]) == bus_aw_q[i]
                                    && BusCountW'(u_ids.wcount_q[i]) == bus_w_q[i]
                                    && slots_on_id[i] == u_ids.count_q[i]);
      quarantine_accounted[i] = u_ids.busy_q[i]
                                || (slots_on_id[i] == '0
                                    && (!u_ids.quar_q[i]
                                        || BusCountW'(u_ids.held_q[i]) == bus_aw_q[i]));
      quarantine_kept[i]      = !quar_past_q[i] || u_ids.quar_q[i] || release_past_q[i]
                                || !axi_rst_ni || !axi_rst_past_q;
    end

    // Same-ID writes keep their issue order in slot_order
    for (int s = 0; s < NumWrites; s++) begin
      for (int t = 0; t < NumWrites; t++) begin
        order_matches[s][t] = s == t || !u_ids.slot_valid_q[s] || !u_ids.slot_valid_q[t]
                              || u_ids.slot_id_q[s] != u_ids.slot_id_q[t]
                              || earlier_q[s][t] == (u_ids.slot_order_q[s] < u_ids.slot_order_q[t]);
      end
    end

    // A write overlapping outstanding writes goes on their ID, any other
    // write on an ID with nothing on the bus
    chained  = 1'b1;
    overlaps = 1'b0;
    for (int s = 0; s < NumWrites; s++) begin
      if (u_ids.slot_valid_q[s] && u_ids.slot_region_q[s] == req_region_i
          && |(u_ids.slot_mask_q[s] & req_mask_i)) begin
        overlaps = 1'b1;
        if (u_ids.slot_id_q[s] != req_id) begin
          chained = 1'b0;
        end
      end
    end
    handed_out_free = !issue_i
                      || (chained && !u_ids.quar_q[req_id]
                          && (overlaps ? u_ids.busy_q[req_id]
                                       : !u_ids.busy_q[req_id] && bus_aw_q[req_id] == '0));

    expiry_legal = timeout == (!b_valid_i && |timed_out) && (!timeout || timed_out[event_id]);
    hold_matches = b_hold == |aged_out;
    status_matches = quarantined == CountW'($countones(u_ids.quar_q)) && idle == !(|u_ids.busy_q);
    events_match   = !b_valid_i
                     || (late == u_ids.quar_q[b_id_i] && unexpected == (bus_aw_q[b_id_i] == '0)
                         && b_err == (u_ids.busy_q[b_id_i] && b_resp_i[1]));
  end

`ifdef FORMAL
  // Yosys form: one expression per clocked assertion
  for (genvar i = 0; i < NumIds; i++) begin : gen_id_checks
    assert property (@(posedge clk_i) !started_q || !rst_ni || one_state[i]);
    assert property (@(posedge clk_i) !started_q || !rst_ni || free_when_clear[i]);
    assert property (@(posedge clk_i) !started_q || !rst_ni || busy_accounted[i]);
    assert property (@(posedge clk_i) !started_q || !rst_ni || quarantine_accounted[i]);
    assert property (@(posedge clk_i) !started_q || quarantine_kept[i]);
    assert property (@(posedge clk_i) !started_q || bus_aw_q[i] <= BusCountW'(NumWrites));
  end

  for (genvar s = 0; s < NumWrites; s++) begin : gen_slot_checks
    assert property (@(posedge clk_i) !started_q || !rst_ni || &order_matches[s]);
  end

  assert property (@(posedge clk_i) !started_q || !rst_ni || handed_out_free);
  assert property (@(posedge clk_i) !started_q || !rst_ni || expiry_legal);
  assert property (@(posedge clk_i) !started_q || !rst_ni || hold_matches);
  assert property (@(posedge clk_i) !started_q || !rst_ni || events_match);
  assert property (@(posedge clk_i) !started_q || !rst_ni || status_matches);

`ifdef NCV_FORMAL_PROGRESS
  for (genvar i = 0; i < NumIds; i++) begin : gen_progress_checks
    assert property (@(posedge clk_i) !started_q || !rst_ni || wait_q[i] <= WaitW'(NumIds));
  end
`endif

`ifdef NCV_FORMAL_COVER
  logic reset_held_quarantine_q;

  always_ff @(posedge clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      reset_held_quarantine_q <= 1'b0;
    end else if (!rst_ni && |u_ids.quar_q) begin
      reset_held_quarantine_q <= 1'b1;
    end
  end

  cover property (@(posedge clk_i) rst_ni && timeout);
  cover property (@(posedge clk_i) rst_ni && issue_i && overlaps);
  cover property (@(posedge clk_i) rst_ni && unexpected);
  cover property (@(posedge clk_i) rst_ni && w_done_i && u_ids.quar_q[w_done_id_i]);
  cover property (@(posedge clk_i) rst_ni && |release_past_q && |u_ids.busy_q);
  cover property (@(posedge clk_i) rst_ni && reset_held_quarantine_q && late);
  cover property (@(posedge clk_i) !rst_ni && axi_rst_ni && late);
`endif
`else
  // Concurrent form for simulation
  for (genvar i = 0; i < NumIds; i++) begin : gen_id_checks
    a_one_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni) one_state[i]);
    a_free_when_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni) free_when_clear[i]);
    a_busy_accounted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) u_ids.busy_q[i] |-> busy_accounted[i]);
    a_quarantine_accounted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !u_ids.busy_q[i] |-> quarantine_accounted[i]);
    a_quarantine_kept :
    assert property (@(posedge clk_i) started_q && quar_past_q[i] |-> quarantine_kept[i]);
    a_bus_bounded :
    assert property (@(posedge clk_i) bus_aw_q[i] <= BusCountW'(NumWrites));
  end

  for (genvar s = 0; s < NumWrites; s++) begin : gen_slot_checks
    a_order_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) &order_matches[s]);
  end

  a_handed_out_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> handed_out_free);
  a_expiry_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expiry_legal);
  a_hold_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_matches);
  a_events_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> events_match);
  a_status_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_matches);

`ifdef NCV_FORMAL_PROGRESS
  for (genvar i = 0; i < NumIds; i++) begin : gen_progress_checks
    a_expiry_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[i] <= WaitW'(NumIds));
  end
`endif
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */

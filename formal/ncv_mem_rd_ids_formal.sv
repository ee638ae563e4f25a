// ============================================================================
// ncv_mem_rd_ids_formal.sv
// Four-ID read pool against a reference pool
// ============================================================================

// The reference takes rst_ni as a synchronous input beside its
// asynchronous axi_rst_ni, so the lint rule on mixed resets is off here
/* verilator lint_off SYNCASYNCNET */
module ncv_mem_rd_ids_formal
  import ncv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic axi_rst_ni,

    input logic          alloc_valid_i,
    input logic    [1:0] alloc_row_i,
    input rob_id_t       alloc_rob_id_i,
    input logic          r_valid_i,
    input logic    [1:0] r_id_i,
    input logic          r_last_i,
    input flush_t        flush_i,
    input logic          epoch_i
);

  localparam int unsigned NumIds = 4;
  localparam int unsigned RowW = 2;
  localparam int unsigned BeatCntW = 2;
  localparam int unsigned IdW = $clog2(NumIds);
  localparam int unsigned CountW = $clog2(NumIds + 1);
  localparam int unsigned WaitW = 3;

  logic                 alloc_ready;
  logic    [   IdW-1:0] alloc_id;
  logic                 deliver_valid;
  logic    [  RowW-1:0] deliver_row;
  logic                 late;
  logic                 unexpected;
  logic    [   IdW-1:0] drop_id;
  logic                 expire_valid;
  logic    [   IdW-1:0] expire_id;
  logic    [  RowW-1:0] expire_row;
  rob_id_t              expire_rob_id;
  logic                 r_hold;
  logic    [CountW-1:0] quarantined;
  logic                 idle;

  ncv_mem_rd_ids #(
      .NumIds(NumIds),
      .RowW  (RowW)
  ) u_ids (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axi_rst_ni     (axi_rst_ni),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_ready_o  (alloc_ready),
      .alloc_id_o     (alloc_id),
      .alloc_row_i    (alloc_row_i),
      .alloc_rob_id_i (alloc_rob_id_i),
      .r_valid_i      (r_valid_i),
      .r_id_i         (r_id_i),
      .r_last_i       (r_last_i),
      .deliver_valid_o(deliver_valid),
      .deliver_row_o  (deliver_row),
      .late_o         (late),
      .unexpected_o   (unexpected),
      .drop_id_o      (drop_id),
      .expire_valid_o (expire_valid),
      .expire_id_o    (expire_id),
      .expire_row_o   (expire_row),
      .expire_rob_id_o(expire_rob_id),
      .flush_i        (flush_i),
      .epoch_i        (epoch_i),
      .r_hold_o       (r_hold),
      .quarantined_o  (quarantined),
      .idle_o         (idle)
  );

  // --------------------------------------------------------------------------
  // Reference pool
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    RefFree,
    RefBusy,
    RefDraining,
    RefQuarantined
  } ref_state_e;

  ref_state_e [NumIds-1:0]               ref_state_q;
  ref_state_e [NumIds-1:0]               ref_state_d;
  rob_id_t    [NumIds-1:0]               ref_rob_id_q;
  logic       [NumIds-1:0][    RowW-1:0] ref_row_q;
  logic       [NumIds-1:0][BeatCntW-1:0] ref_beats_q;
  logic       [NumIds-1:0][         1:0] ref_epochs_q;
  logic       [NumIds-1:0][   WaitW-1:0] wait_q;

  logic       [NumIds-1:0]               ref_free;
  logic       [NumIds-1:0]               ref_busy;
  logic       [NumIds-1:0]               ref_draining;
  logic       [NumIds-1:0]               ref_quarantined;
  logic       [NumIds-1:0]               beat_on;
  logic       [NumIds-1:0]               last_on;
  logic       [NumIds-1:0]               owner_killed;
  logic       [NumIds-1:0]               timed_out;
  logic       [NumIds-1:0]               reported;
  logic                                  allocated;
  logic       [CountW-1:0]               ref_quarantined_count;

  assign allocated = alloc_valid_i && alloc_ready;

  always_comb begin
    ref_quarantined_count = '0;
    for (int i = 0; i < NumIds; i++) begin
      ref_free[i] = ref_state_q[i] == RefFree;
      ref_busy[i] = ref_state_q[i] == RefBusy;
      ref_draining[i] = ref_state_q[i] == RefDraining;
      ref_quarantined[i] = ref_state_q[i] == RefQuarantined;
      beat_on[i] = r_valid_i && r_id_i == IdW'(i);
      last_on[i] = beat_on[i] && r_last_i;
      owner_killed[i] = ref_busy[i] && flush_i.valid &&
          (flush_i.all || !rob_older(ref_rob_id_q[i], flush_i.rob_id));
      timed_out[i] = (ref_busy[i] || ref_draining[i]) && ref_epochs_q[i] == 2'd2 && !beat_on[i];
      reported[i] = expire_valid && expire_id == IdW'(i);
      ref_quarantined_count = ref_quarantined_count + CountW'(ref_quarantined[i]);
    end
  end

  // A timed-out live read leaves when it is reported, and a timed-out
  // draining or just-killed read leaves at once.
  always_comb begin
    ref_state_d = ref_state_q;
    for (int i = 0; i < NumIds; i++) begin
      unique case (ref_state_q[i])
        RefFree: begin
          if (allocated && alloc_id == IdW'(i)) begin
            ref_state_d[i] = RefBusy;
          end
        end
        RefBusy: begin
          if (last_on[i]) begin
            ref_state_d[i] = RefFree;
          end else if (timed_out[i] && (owner_killed[i] || reported[i])) begin
            ref_state_d[i] = RefQuarantined;
          end else if (owner_killed[i]) begin
            ref_state_d[i] = RefDraining;
          end
        end
        RefDraining: begin
          if (last_on[i]) begin
            ref_state_d[i] = RefFree;
          end else if (timed_out[i]) begin
            ref_state_d[i] = RefQuarantined;
          end
        end
        default: begin
          if (last_on[i]) begin
            ref_state_d[i] = RefFree;
          end
        end
      endcase
    end
  end

  // Busy and draining reads are dropped by a unit reset, quarantine is not.
  // A last beat in reset still frees its quarantined ID.
  always_ff @(posedge clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      ref_state_q  <= {NumIds{RefFree}};
      ref_rob_id_q <= '0;
      ref_row_q    <= '0;
      ref_beats_q  <= '0;
      ref_epochs_q <= '0;
      wait_q       <= '0;
    end else if (!rst_ni) begin
      for (int i = 0; i < NumIds; i++) begin
        if (!ref_quarantined[i] || last_on[i]) begin
          ref_state_q[i] <= RefFree;
        end
      end
      ref_epochs_q <= '0;
      wait_q       <= '0;
    end else begin
      ref_state_q <= ref_state_d;

      for (int i = 0; i < NumIds; i++) begin
        if ((ref_busy[i] || ref_draining[i]) && epoch_i && ref_epochs_q[i] != 2'd2) begin
          ref_epochs_q[i] <= ref_epochs_q[i] + 2'd1;
        end
        if (ref_busy[i] && beat_on[i]) begin
          ref_beats_q[i] <= ref_beats_q[i] + BeatCntW'(1);
        end
        if (ref_state_d[i] != RefBusy) begin
          wait_q[i] <= '0;
        end else if (timed_out[i] && !owner_killed[i] && !reported[i] && wait_q[i] != '1) begin
          wait_q[i] <= wait_q[i] + WaitW'(1);
        end
      end

      if (allocated) begin
        ref_rob_id_q[alloc_id] <= alloc_rob_id_i;
        ref_row_q[alloc_id]    <= alloc_row_i;
        ref_beats_q[alloc_id]  <= '0;
        ref_epochs_q[alloc_id] <= '0;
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
  logic hold_past_q;

  always_ff @(posedge clk_i) begin
    started_q      <= 1'b1;
    rst_past_q     <= rst_ni;
    axi_rst_past_q <= axi_rst_ni;
    hold_past_q    <= r_hold && rst_ni;
  end

  // Both resets in the first cycle, and the interconnect reset comes with
  // a unit reset. A unit reset alone starts only while the pool is idle,
  // and nothing is accepted while it is asserted. A beat taken at the port
  // in the cycle before a unit reset reaches the pool in its first cycle,
  // and none comes later in the reset, which rd_entry.sby proves for the
  // read engine.
  assume property (@(posedge clk_i) started_q || (!rst_ni && !axi_rst_ni));
  assume property (@(posedge clk_i) axi_rst_ni || !rst_ni);
  assume property (@(posedge clk_i) rst_ni || !rst_past_q || !axi_rst_ni
                                    || !(|(ref_busy | ref_draining)));
  assume property (@(posedge clk_i) rst_ni || !alloc_valid_i);
  assume property (@(posedge clk_i) rst_ni || rst_past_q || !r_valid_i);

`ifdef NCV_FORMAL_PROGRESS
  // No beat is taken while RREADY is held, except one already registered
  // in the first cycle of the hold (rd_entry.sby). Epochs and burst lengths
  // are free.
  assume property (@(posedge clk_i) !r_valid_i || !r_hold || !hold_past_q);
`endif

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic [NumIds-1:0] one_state;
  logic [NumIds-1:0] state_matches;
  logic [NumIds-1:0] quarantine_kept;
  logic [NumIds-1:0] quar_past_q;
  logic [NumIds-1:0] last_past_q;
  logic              handed_out_free;
  logic              pool_offered;
  logic              expiry_legal;
  logic              delivery_matches;
  logic              drops_match;
  logic              status_matches;
  logic              hold_matches;

  always_ff @(posedge clk_i) begin
    quar_past_q <= u_ids.quar_q;
    last_past_q <= last_on;
  end

  always_comb begin
    for (int i = 0; i < NumIds; i++) begin
      one_state[i] = $countones({u_ids.busy_q[i], u_ids.drain_q[i], u_ids.quar_q[i]}) <= 1;
      state_matches[i]   = u_ids.busy_q[i] == ref_busy[i]
                           && u_ids.drain_q[i] == ref_draining[i]
                           && u_ids.quar_q[i] == ref_quarantined[i];
      quarantine_kept[i] = !quar_past_q[i] || u_ids.quar_q[i] || last_past_q[i]
                           || !axi_rst_ni || !axi_rst_past_q;
    end

    handed_out_free = !allocated || ref_free[alloc_id];
    pool_offered = alloc_ready == |ref_free;
    expiry_legal     = !expire_valid || (timed_out[expire_id] && ref_busy[expire_id]
                                         && !owner_killed[expire_id]
                                         && expire_row == ref_row_q[expire_id]
                                         && expire_rob_id == ref_rob_id_q[expire_id]);
    delivery_matches = deliver_valid == (r_valid_i && ref_busy[r_id_i] && !owner_killed[r_id_i])
                       && (!deliver_valid
                           || deliver_row == ref_row_q[r_id_i] + RowW'(ref_beats_q[r_id_i]));
    drops_match      = late == (last_on[r_id_i] && ref_quarantined[r_id_i])
                       && unexpected == (r_valid_i && ref_free[r_id_i])
                       && drop_id == r_id_i;
    status_matches = quarantined == ref_quarantined_count && idle == !(|(ref_busy | ref_draining));
    hold_matches = 1'b0;
    for (int i = 0; i < NumIds; i++) begin
      if (ref_busy[i] && ref_epochs_q[i] == 2'd2) begin
        hold_matches = 1'b1;
      end
    end
    hold_matches = r_hold == hold_matches;
  end

`ifdef FORMAL
  // Yosys form: one expression per clocked assertion
  for (genvar i = 0; i < NumIds; i++) begin : gen_id_checks
    assert property (@(posedge clk_i) !started_q || !rst_ni || one_state[i]);
    assert property (@(posedge clk_i) !started_q || !rst_ni || state_matches[i]);
    assert property (@(posedge clk_i) !started_q || quarantine_kept[i]);
  end

  assert property (@(posedge clk_i) !started_q || !rst_ni || handed_out_free);
  assert property (@(posedge clk_i) !started_q || !rst_ni || pool_offered);
  assert property (@(posedge clk_i) !started_q || !rst_ni || expiry_legal);
  assert property (@(posedge clk_i) !started_q || !rst_ni || delivery_matches);
  assert property (@(posedge clk_i) !started_q || !rst_ni || drops_match);
  assert property (@(posedge clk_i) !started_q || !rst_ni || status_matches);
  assert property (@(posedge clk_i) !started_q || !rst_ni || hold_matches);

`ifdef NCV_FORMAL_PROGRESS
  for (genvar i = 0; i < NumIds; i++) begin : gen_progress_checks
    assert property (@(posedge clk_i) !started_q || !rst_ni || wait_q[i] < WaitW'(NumIds));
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

  cover property (@(posedge clk_i) rst_ni && expire_valid);
  cover property (@(posedge clk_i) rst_ni && |(ref_draining & timed_out));
  cover property (@(posedge clk_i) rst_ni && deliver_valid && ref_beats_q[r_id_i] != '0);
  cover property (@(posedge clk_i) rst_ni && !alloc_ready && quarantined == '0);
  cover property (@(posedge clk_i) rst_ni && reset_held_quarantine_q && late);
  cover property (@(posedge clk_i) !rst_ni && axi_rst_ni && late);
`endif
`else
  // Concurrent form for simulation
  for (genvar i = 0; i < NumIds; i++) begin : gen_id_checks
    a_one_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni) one_state[i]);
    a_state_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) state_matches[i]);
    a_quarantine_kept :
    assert property (@(posedge clk_i) started_q && quar_past_q[i] |-> quarantine_kept[i]);
  end

  a_handed_out_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) allocated |-> handed_out_free);
  a_pool_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_offered);
  a_expiry_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expire_valid |-> expiry_legal);
  a_delivery_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> delivery_matches);
  a_drops_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> drops_match);
  a_status_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_matches);
  a_hold_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_matches);

`ifdef NCV_FORMAL_PROGRESS
  for (genvar i = 0; i < NumIds; i++) begin : gen_progress_checks
    a_expiry_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[i] < WaitW'(NumIds));
  end
`endif
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */

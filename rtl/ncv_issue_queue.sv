// ============================================================================
// ncv_issue_queue.sv
// Issue queue with age-matrix select
// ============================================================================

module ncv_issue_queue
  import ncv_pkg::*;
  import ncv_issue_pkg::*;
#(
    parameter  int unsigned Entries     = QueueEntries,
    parameter  bit          InOrder     = 1'b0,
    parameter  bit          FirstBeats  = 1'b0,
    parameter  bit          HoldChained = 1'b0,
    parameter  bit          HoldOffer   = 1'b0,
    localparam int unsigned IdxW        = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                  insert_i,
    input  queue_key_t            key_i,
    output logic                  ready_o,
    output logic       [IdxW-1:0] free_idx_o,

    input flush_t flush_i,

    // Registers that satisfy need_all, and the beat 0 state for the first
    // beats
    input preg_vec_t                source_ready_i,
    input preg_vec_t                stored0_i,
    input vrf_wb_t   [NumBanks-1:0] wb_i,
    input preg_vec_t                incomplete_i,

    // Pipes that can take an instruction this cycle, by entry pipe bit.
    // The payload is held outside and read through read_o, which is the
    // pick, or the registered head of an in-order queue.
    input  logic       [        1:0] pipe_avail_i,
    output logic                     cand_valid_o,
    output queue_key_t               cand_key_o,
    output logic       [Entries-1:0] read_o,
    input  logic                     take_i
);

  logic       [Entries-1:0]              valid_q;
  queue_key_t [Entries-1:0]              key_q;
  logic       [Entries-1:0][Entries-1:0] older_q;

  logic       [Entries-1:0]              wake;
  logic       [Entries-1:0]              held;
  logic       [Entries-1:0]              blocked;
  logic       [Entries-1:0]              eligible;
  logic       [Entries-1:0]              pick;
  logic       [Entries-1:0]              pick_age;
  logic       [Entries-1:0]              flushed;
  logic       [   IdxW-1:0]              free_idx;

  // --------------------------------------------------------------------------
  // Wake-up
  // --------------------------------------------------------------------------

  for (genvar idx = 0; idx < Entries; idx++) begin : g_wake
    logic [   Entries-1:0] older_same_pipe;
    logic [NumStreams-1:0] first_written;

    // Beat 0 of a register is broadcast only by bank {preg[0], 0}, so each
    // stream compares its register with that bank alone. This keeps the
    // write-back ports off the wide decode and reduction of the scoreboard.
    for (genvar st = 0; st < NumStreams; st++) begin : g_first
      preg_t first_preg;
      logic  bank_valid;
      preg_t bank_preg;

      assign first_preg = key_q[idx].first.preg[st];
      assign bank_valid = wb_i[{first_preg[0], 1'b0}].valid;
      assign bank_preg = wb_i[{first_preg[0], 1'b0}].preg;
      assign first_written[st] = !key_q[idx].first.need[st] || stored0_i[first_preg] ||
                                 (bank_valid && bank_preg == first_preg);
    end

    assign wake[idx] = ((key_q[idx].need_all & ~source_ready_i) == '0) &&
                       (!FirstBeats || (&first_written));

    // A consumer that chains on a source still being written may hold its
    // sequencer for as long as that producer is held, and a load can be held
    // behind a store that waits for an older instruction of this very pipe.
    // So a chaining entry goes only when no older entry wants that pipe.
    for (genvar other = 0; other < Entries; other++) begin : g_older
      assign older_same_pipe[other] = valid_q[other] && older_q[other][idx] &&
                                      key_q[other].pipe == key_q[idx].pipe;
    end

    assign held[idx] = HoldChained && ((key_q[idx].need_all & incomplete_i) != '0);
    assign blocked[idx] = held[idx] && (older_same_pipe != '0);

    assign eligible[idx] = valid_q[idx] && wake[idx] && !blocked[idx] &&
                           pipe_avail_i[key_q[idx].pipe];
  end

  // --------------------------------------------------------------------------
  // Select
  // --------------------------------------------------------------------------

  for (genvar idx = 0; idx < Entries; idx++) begin : g_pick
    logic [Entries-1:0] older_col;

    for (genvar other = 0; other < Entries; other++) begin : g_col
      assign older_col[other] = older_q[other][idx];
    end

    if (InOrder) begin : g_in_order
      assign pick_age[idx] = eligible[idx] && ((valid_q & older_col) == '0);
    end else begin : g_oldest_ready
      assign pick_age[idx] = eligible[idx] && ((eligible & older_col) == '0);
    end
  end

  // An offer that was not taken is repeated until taken or flushed, so an
  // older entry waking up cannot change a pending hand-off
  if (HoldOffer) begin : g_hold_offer
    logic [Entries-1:0] offer_q;
    logic [Entries-1:0] offered;

    assign offered = offer_q & eligible;
    assign pick    = (offered != '0) ? offered : pick_age;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) offer_q <= '0;
      else offer_q <= take_i ? '0 : pick;
    end
  end else begin : g_no_offer
    assign pick = pick_age;
  end

  always_comb begin
    cand_key_o = '0;
    for (int idx = 0; idx < Entries; idx++) begin
      if (pick[idx]) cand_key_o |= key_q[idx];
    end
  end

  // Oldest-ready select always picks when an entry is eligible, which
  // keeps the pick itself off the valid. A flush only clears the valid, so
  // it never reaches the pick or the payload select.
  if (InOrder || HoldOffer) begin : g_cand_pick
    assign cand_valid_o = pick != '0 && !flush_i.valid;
  end else begin : g_cand_eligible
    assign cand_valid_o = eligible != '0 && !flush_i.valid;
  end

  // --------------------------------------------------------------------------
  // Insert and remove
  // --------------------------------------------------------------------------

  always_comb begin
    free_idx = '0;
    for (int idx = Entries - 1; idx >= 0; idx--) begin
      if (!valid_q[idx]) free_idx = IdxW'(idx);
    end
  end

  for (genvar idx = 0; idx < Entries; idx++) begin : g_flush
    assign flushed[idx] = valid_q[idx] && flush_hits(flush_i, key_q[idx].rob_id);
  end

  assign ready_o    = !(&valid_q);
  assign free_idx_o = free_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      older_q <= '0;
    end else begin
      valid_q <= valid_q & ~flushed & ~(take_i ? pick : '0);
      if (insert_i) begin
        valid_q[free_idx] <= 1'b1;
        for (int idx = 0; idx < Entries; idx++) begin
          older_q[idx][free_idx] <= valid_q[idx];
          older_q[free_idx][idx] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert_i) key_q[free_idx] <= key_i;
  end

  // --------------------------------------------------------------------------
  // Payload read
  // --------------------------------------------------------------------------

  // An in-order queue can only hand over its oldest entry, so that entry is
  // found a cycle ahead from the next valid and age state. The payload is
  // then read through a registered select, which keeps the wake-up and the
  // pick off the micro-op to the address unit.
  if (InOrder) begin : g_head
    logic [Entries-1:0]              head_q;
    logic [Entries-1:0]              head_d;
    logic [Entries-1:0]              valid_d;
    logic [Entries-1:0][Entries-1:0] older_d;

    always_comb begin
      valid_d = valid_q & ~flushed & ~(take_i ? pick : '0);
      older_d = older_q;
      if (insert_i) begin
        valid_d[free_idx] = 1'b1;
        for (int idx = 0; idx < Entries; idx++) begin
          older_d[idx][free_idx] = valid_q[idx];
          older_d[free_idx][idx] = 1'b0;
        end
      end
    end

    for (genvar idx = 0; idx < Entries; idx++) begin : g_head_entry
      logic [Entries-1:0] older_col_d;

      for (genvar other = 0; other < Entries; other++) begin : g_col
        assign older_col_d[other] = older_d[other][idx];
      end

      assign head_d[idx] = valid_d[idx] && ((valid_d & older_col_d) == '0);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) head_q <= '0;
      else head_q <= head_d;
    end

    assign read_o = head_q;
  end else begin : g_pick_read
    assign read_o = pick;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property ($onehot0(pick))
  else $error("more than one entry selected");

  assert property ((pick & ~read_o) == '0)
  else $error("pick outside the payload read");

  assert property (insert_i |-> ready_o)
  else $error("insert into a full queue");

  assert property (insert_i |-> !valid_q[free_idx])
  else $error("insert over a valid entry");

  assert property (take_i |-> cand_valid_o)
  else $error("take without a candidate");

  assert property (cand_valid_o |-> !flush_i.valid)
  else $error("select in a flush cycle");

  assert property (cand_valid_o == (pick != '0 && !flush_i.valid))
  else $error("candidate valid and pick disagree");

  if (HoldOffer) begin : g_offer_check
    assert property (cand_valid_o && !take_i |=> flush_i.valid || cand_valid_o)
    else $error("offer withdrawn before it was taken");

    assert property (cand_valid_o && !take_i |=> flush_i.valid || $stable(pick))
    else $error("offer changed before it was taken");
  end

  if (InOrder) begin : g_head_check
    for (genvar idx = 0; idx < Entries; idx++) begin : g_head_entry_check
      assert property (read_o[idx] == (valid_q[idx] && (valid_q & g_pick[idx].older_col) == '0))
      else $error("registered head is not the oldest entry");
    end
  end

  // Age order is a strict order over the valid entries
  for (genvar row = 0; row < Entries; row++) begin : g_age_row
    for (genvar col = row + 1; col < Entries; col++) begin : g_age_col
      assert property (valid_q[row] && valid_q[col] |-> older_q[row][col] != older_q[col][row])
      else $error("age matrix inconsistent");

      assert property (valid_q[row] && valid_q[col] |-> older_q[row][col] == rob_older(
          key_q[row].rob_id, key_q[col].rob_id
      ))
      else $error("age matrix disagrees with ROB order");
    end
  end
`endif

endmodule

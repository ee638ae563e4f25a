// ============================================================================
// ncv_mem_wr_track.sv
// Outstanding W bursts and B responses per store
// ============================================================================

module ncv_mem_wr_track
  import ncv_pkg::*;
#(
    parameter  ncv_cfg_t    Cfg      = NcvCfg,
    localparam int unsigned WriteIds = Cfg.write_ids,
    localparam int unsigned IdW      = $clog2(WriteIds),
    localparam int unsigned StSlots  = Cfg.rob_entries,
    localparam int unsigned StSlotW  = $clog2(StSlots)
) (
    input logic clk_i,
    input logic rst_ni,

    // AW issue
    input logic               issue_i,
    input logic [    IdW-1:0] issue_id_i,
    input logic [StSlotW-1:0] issue_slot_i,

    // Last W beat of a burst
    input logic               w_done_i,
    input logic [StSlotW-1:0] w_done_slot_i,

    // B response and expiry
    input logic           b_valid_i,
    input logic [IdW-1:0] b_id_i,
    input logic           timeout_i,
    input logic [IdW-1:0] timeout_id_i,

    output logic [StSlots-1:0] w_busy_o,
    output logic [StSlots-1:0] b_busy_o
);

  localparam int unsigned CntW = IdW + 1;

  typedef logic [StSlotW-1:0] slot_t;

  // ==========================================================================
  // B tracking
  // ==========================================================================

  // Mirrors the pool's crediting: a B response completes the oldest write on
  // its ID, and an expiry releases every write on the ID. order is the place
  // of a write among the writes on its ID, 0 for the oldest.
  typedef struct packed {
    logic           valid;
    logic [IdW-1:0] id;
    slot_t          slot;
    logic [IdW-1:0] order;
  } track_t;

  track_t [WriteIds-1:0]           track_q;
  logic   [WriteIds-1:0][CntW-1:0] id_cnt_q;
  logic   [WriteIds-1:0]           track_free;
  logic   [     IdW-1:0]           track_pick;
  logic                            b_hit;
  logic   [     IdW-1:0]           issue_order;

  // The pool grants no ID in a cycle with an expiry and holds at most as many
  // writes as there are entries, so the entry and the order of a new write
  // come from registered state.
  always_comb begin
    track_free = '0;
    for (int t = 0; t < WriteIds; t++) begin
      track_free[t] = !track_q[t].valid;
    end
    track_pick = '0;
    for (int t = WriteIds - 1; t >= 0; t--) begin
      if (track_free[t]) begin
        track_pick = IdW'(t);
      end
    end
    b_hit       = b_valid_i && id_cnt_q[b_id_i] != '0;
    issue_order = IdW'(id_cnt_q[issue_id_i] - CntW'(b_hit && b_id_i == issue_id_i));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q  <= '0;
      id_cnt_q <= '0;
    end else begin
      // Entries
      for (int t = 0; t < WriteIds; t++) begin
        if (track_q[t].valid && timeout_i && track_q[t].id == timeout_id_i) begin
          track_q[t].valid <= 1'b0;
        end else if (track_q[t].valid && b_valid_i && track_q[t].id == b_id_i) begin
          if (track_q[t].order == '0) begin
            track_q[t].valid <= 1'b0;
          end else begin
            track_q[t].order <= track_q[t].order - IdW'(1);
          end
        end
      end
      if (issue_i) begin
        track_q[track_pick] <= '{
            valid: 1'b1,
            id: issue_id_i,
            slot: issue_slot_i,
            order: issue_order
        };
      end

      // Writes per ID
      for (int i = 0; i < WriteIds; i++) begin
        if (timeout_i && timeout_id_i == IdW'(i)) begin
          id_cnt_q[i] <= '0;
        end else begin
          id_cnt_q[i] <= id_cnt_q[i] + CntW'(issue_i && issue_id_i == IdW'(i))
                         - CntW'(b_hit && b_id_i == IdW'(i));
        end
      end
    end
  end

  // ==========================================================================
  // W bursts
  // ==========================================================================

  // From AW issue to the last W beat
  logic [StSlots-1:0][CntW-1:0] w_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_cnt_q <= '0;
    end else begin
      for (int s = 0; s < StSlots; s++) begin
        w_cnt_q[s] <= w_cnt_q[s] + CntW'(issue_i && issue_slot_i == slot_t'(s))
                      - CntW'(w_done_i && w_done_slot_i == slot_t'(s));
      end
    end
  end

  // A store waits for B while any write of it is tracked
  always_comb begin
    b_busy_o = '0;
    for (int s = 0; s < StSlots; s++) begin
      w_busy_o[s] = w_cnt_q[s] != '0;
    end
    for (int t = 0; t < WriteIds; t++) begin
      if (track_q[t].valid) begin
        b_busy_o[track_q[t].slot] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_track_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> track_free != '0)
  else $error("more writes than the pool can hold");

  a_issue_no_expiry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> !timeout_i)
  else $error("write issued in a cycle with an expiry");

  a_w_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_done_i |-> w_busy_o[w_done_slot_i])
  else $error("W burst done for a store with none outstanding");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

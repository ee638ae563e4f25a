// ============================================================================
// ncv_mem_wr_track.sv
// Outstanding W bursts and B responses per store
// ============================================================================

module ncv_mem_wr_track
  import ncv_pkg::*;
  import ncv_mem_pkg::*;
#(
    localparam int unsigned IdW = $clog2(NumWriteIds)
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

  localparam int unsigned CntW = 5;

  typedef logic [StSlotW-1:0] slot_t;

  // ==========================================================================
  // B tracking
  // ==========================================================================

  // Mirrors the pool's crediting: a B response completes the oldest write on
  // its ID, and an expiry releases every write on the ID.
  typedef struct packed {
    logic           valid;
    logic [IdW-1:0] id;
    slot_t          slot;
    logic [IdW-1:0] order;
  } track_t;

  track_t [NumWriteIds-1:0]           track_q;
  track_t [NumWriteIds-1:0]           track_d;
  logic   [NumWriteIds-1:0]           track_free;
  logic   [        IdW-1:0]           track_pick;
  logic   [          IdW:0]           same_id;
  logic   [    StSlots-1:0][CntW-1:0] b_cnt_q;
  logic   [    StSlots-1:0][CntW-1:0] b_dec;

  always_comb begin
    track_d = track_q;
    b_dec   = '0;
    for (int t = 0; t < NumWriteIds; t++) begin
      if (track_q[t].valid && timeout_i && track_q[t].id == timeout_id_i) begin
        track_d[t].valid       = 1'b0;
        b_dec[track_q[t].slot] = b_dec[track_q[t].slot] + CntW'(1);
      end else if (track_q[t].valid && b_valid_i && track_q[t].id == b_id_i) begin
        if (track_q[t].order == '0) begin
          track_d[t].valid       = 1'b0;
          b_dec[track_q[t].slot] = b_dec[track_q[t].slot] + CntW'(1);
        end else begin
          track_d[t].order = track_q[t].order - IdW'(1);
        end
      end
    end

    track_free = '0;
    same_id    = '0;
    for (int t = 0; t < NumWriteIds; t++) begin
      track_free[t] = !track_d[t].valid;
      if (track_d[t].valid && track_d[t].id == issue_id_i) begin
        same_id = same_id + (IdW + 1)'(1);
      end
    end
    track_pick = '0;
    for (int t = NumWriteIds - 1; t >= 0; t--) begin
      if (track_free[t]) begin
        track_pick = IdW'(t);
      end
    end
    if (issue_i) begin
      track_d[track_pick] = '{
          valid: 1'b1,
          id: issue_id_i,
          slot: issue_slot_i,
          order: IdW'(same_id)
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= '0;
      b_cnt_q <= '0;
    end else begin
      track_q <= track_d;
      for (int s = 0; s < StSlots; s++) begin
        b_cnt_q[s] <= b_cnt_q[s] - b_dec[s] + CntW'(issue_i && issue_slot_i == slot_t'(s));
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

  always_comb begin
    for (int s = 0; s < StSlots; s++) begin
      w_busy_o[s] = w_cnt_q[s] != '0;
      b_busy_o[s] = b_cnt_q[s] != '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_track_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> track_free != '0)
  else $error("more writes than the pool can hold");

  a_w_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_done_i |-> w_busy_o[w_done_slot_i])
  else $error("W burst done for a store with none outstanding");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

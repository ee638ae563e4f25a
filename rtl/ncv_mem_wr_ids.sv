// ============================================================================
// ncv_mem_wr_ids.sv
// Write ID pool, overlap chaining, watchdog and quarantine
// ============================================================================

module ncv_mem_wr_ids
  import ncv_pkg::*;
#(
    parameter  int unsigned NumIds    = NumWriteIds,
    parameter  int unsigned NumWrites = NumWriteIds,
    parameter  int unsigned RegionW   = PaddrW - 7,
    parameter  int unsigned MaskW     = 128,
    localparam int unsigned IdW       = $clog2(NumIds),
    localparam int unsigned SlotW     = $clog2(NumWrites),
    localparam int unsigned CountW    = $clog2(NumWrites + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic axi_rst_ni,

    // Oldest write to send: its 128-byte region and byte strobes
    input  logic               req_valid_i,
    input  logic [RegionW-1:0] req_region_i,
    input  logic [  MaskW-1:0] req_mask_i,
    input  logic [ PaddrW-1:0] req_addr_i,
    output logic               req_ok_o,
    output logic [    IdW-1:0] req_id_o,
    input  logic               issue_i,

    // W burst of a write accepted, in AW order
    input logic           w_done_i,
    input logic [IdW-1:0] w_done_id_i,

    // B response accepted on the bus
    input logic           b_valid_i,
    input logic [IdW-1:0] b_id_i,
    input logic [    1:0] b_resp_i,

    input logic epoch_i,

    // Events for RAS
    output logic              b_err_o,
    output logic              late_o,
    output logic              unexpected_o,
    output logic              timeout_o,
    output logic [   IdW-1:0] event_id_o,
    output logic [PaddrW-1:0] event_addr_o,

    // BREADY is held low while an expiry waits
    output logic b_hold_o,

    output logic [CountW-1:0] quarantined_o,
    output logic              idle_o
);

  // Expired IDs wait here until reported
  localparam logic [1:0] AgeExpired = 2'd2;

  // --------------------------------------------------------------------------
  // Outstanding writes
  // --------------------------------------------------------------------------

  // One slot per write on the bus. order is its place among the writes on
  // its ID, 0 for the oldest, which the next B response completes. wcount
  // counts the writes of an ID whose W burst has been accepted.
  logic [NumWrites-1:0]              slot_valid_q;
  logic [NumWrites-1:0][    IdW-1:0] slot_id_q;
  logic [NumWrites-1:0][RegionW-1:0] slot_region_q;
  logic [NumWrites-1:0][  MaskW-1:0] slot_mask_q;
  logic [NumWrites-1:0][ PaddrW-1:0] slot_addr_q;
  logic [NumWrites-1:0][  SlotW-1:0] slot_order_q;

  logic [   NumIds-1:0]              busy_q;
  logic [   NumIds-1:0][ CountW-1:0] count_q;
  logic [   NumIds-1:0][ CountW-1:0] wcount_q;
  logic [   NumIds-1:0][        1:0] age_q;
  logic [   NumIds-1:0]              quar_q;
  logic [   NumIds-1:0][ CountW-1:0] held_q;

  // --------------------------------------------------------------------------
  // Overlap and ID choice
  // --------------------------------------------------------------------------

  logic [NumWrites-1:0]              overlap;
  logic [   NumIds-1:0]              overlap_ids;
  logic [   NumIds-1:0]              free_ids;
  logic [      IdW-1:0]              free_id;
  logic [      IdW-1:0]              chain_id;
  logic [NumWrites-1:0]              free_slots;
  logic [    SlotW-1:0]              free_slot;

  always_comb begin
    overlap_ids = '0;
    for (int s = 0; s < NumWrites; s++) begin
      overlap[s] = slot_valid_q[s] && slot_region_q[s] == req_region_i
                   && |(slot_mask_q[s] & req_mask_i);
      if (overlap[s]) begin
        overlap_ids[slot_id_q[s]] = 1'b1;
      end
    end
  end

  assign free_ids   = ~(busy_q | quar_q);
  assign free_slots = ~slot_valid_q;

  always_comb begin
    free_id   = '0;
    chain_id  = '0;
    free_slot = '0;
    for (int i = NumIds - 1; i >= 0; i--) begin
      if (free_ids[i]) begin
        free_id = IdW'(i);
      end
      if (overlap_ids[i]) begin
        chain_id = IdW'(i);
      end
    end
    for (int s = NumWrites - 1; s >= 0; s--) begin
      if (free_slots[s]) begin
        free_slot = SlotW'(s);
      end
    end
  end

  // A write that overlaps writes on two IDs waits until one ID remains
  always_comb begin
    req_ok_o = 1'b0;
    req_id_o = free_id;
    if (req_valid_i && |free_slots && !timeout_o) begin
      if (overlap_ids == '0) begin
        req_ok_o = |free_ids;
      end else if ((overlap_ids & (overlap_ids - 1'b1)) == '0) begin
        req_ok_o = 1'b1;
        req_id_o = chain_id;
      end
    end
  end

  // --------------------------------------------------------------------------
  // B responses, expiry and events
  // --------------------------------------------------------------------------

  logic                 b_busy;
  logic [NumWrites-1:0] b_slot;
  logic [   NumIds-1:0] aged_out;
  logic [   NumIds-1:0] expired;
  logic [   NumIds-1:0] expire_pick;
  logic [   NumIds-1:0] aging;

  always_comb begin
    b_busy = b_valid_i && busy_q[b_id_i];
    for (int s = 0; s < NumWrites; s++) begin
      b_slot[s] = b_busy && slot_valid_q[s] && slot_id_q[s] == b_id_i && slot_order_q[s] == '0;
    end
  end

  // An ID ages once its oldest write has sent its W burst
  always_comb begin
    for (int i = 0; i < NumIds; i++) begin
      aging[i] = wcount_q[i] != '0;
    end
    for (int i = 0; i < NumIds; i++) begin
      aged_out[i] = busy_q[i] && age_q[i] == AgeExpired;
      expired[i]  = aged_out[i] && !(b_valid_i && b_id_i == IdW'(i));
    end
    expire_pick = expired & ~(expired - NumIds'(1));
  end

  // An expiry is reported only in a cycle without a B response. Holding
  // BREADY low while one waits lets the registered B drain, so a stream of
  // responses on other IDs delays a report by one cycle at most.
  assign b_hold_o = |aged_out;

  // One event per cycle. A B response takes precedence and an expiry waits.
  always_comb begin
    b_err_o      = 1'b0;
    late_o       = 1'b0;
    unexpected_o = 1'b0;
    timeout_o    = 1'b0;
    event_id_o   = b_id_i;
    event_addr_o = '0;
    if (b_valid_i) begin
      for (int s = 0; s < NumWrites; s++) begin
        if (b_slot[s]) begin
          event_addr_o = slot_addr_q[s];
        end
      end
      b_err_o      = b_busy && (b_resp_i == AxiRespSlverr || b_resp_i == AxiRespDecerr);
      late_o       = quar_q[b_id_i];
      unexpected_o = !busy_q[b_id_i] && !quar_q[b_id_i];
    end else if (|expired) begin
      timeout_o = 1'b1;
      for (int i = 0; i < NumIds; i++) begin
        if (expire_pick[i]) begin
          event_id_o = IdW'(i);
        end
      end
      for (int s = 0; s < NumWrites; s++) begin
        if (slot_valid_q[s] && slot_id_q[s] == event_id_o && slot_order_q[s] == '0) begin
          event_addr_o = slot_addr_q[s];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  logic [NumIds-1:0] timeout_ids;
  logic              w_counted;

  assign timeout_ids = timeout_o ? expire_pick : '0;
  assign w_counted   = w_done_i && busy_q[w_done_id_i] && !timeout_ids[w_done_id_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      slot_id_q     <= '0;
      slot_region_q <= '0;
      slot_mask_q   <= '0;
      slot_addr_q   <= '0;
      slot_order_q  <= '0;
      wcount_q      <= '0;
      busy_q        <= '0;
      count_q       <= '0;
      age_q         <= '0;
    end else begin
      // Slots
      for (int s = 0; s < NumWrites; s++) begin
        if (b_busy && slot_valid_q[s] && slot_id_q[s] == b_id_i) begin
          if (b_slot[s]) begin
            slot_valid_q[s] <= 1'b0;
          end else begin
            slot_order_q[s] <= slot_order_q[s] - SlotW'(1);
          end
        end
        if (slot_valid_q[s] && timeout_ids[slot_id_q[s]]) begin
          slot_valid_q[s] <= 1'b0;
        end
      end

      // IDs
      for (int i = 0; i < NumIds; i++) begin
        if (epoch_i && busy_q[i] && aging[i] && age_q[i] != AgeExpired) begin
          age_q[i] <= age_q[i] + 2'd1;
        end
        if (timeout_ids[i]) begin
          busy_q[i]   <= 1'b0;
          count_q[i]  <= '0;
          wcount_q[i] <= '0;
        end
      end

      // A W burst of a write already timed out is ignored. A W burst and a
      // B response on different IDs in one cycle update both counts.
      if (w_counted) begin
        wcount_q[w_done_id_i] <= wcount_q[w_done_id_i] + CountW'(1)
                                 - CountW'(b_busy && b_id_i == w_done_id_i);
      end
      if (b_busy && !(w_counted && b_id_i == w_done_id_i)) begin
        wcount_q[b_id_i] <= wcount_q[b_id_i] - CountW'(1);
      end

      if (b_busy) begin
        age_q[b_id_i]   <= '0;
        count_q[b_id_i] <= count_q[b_id_i] - CountW'(1);
        if (count_q[b_id_i] == CountW'(1) && !(issue_i && req_id_o == b_id_i)) begin
          busy_q[b_id_i] <= 1'b0;
        end
      end

      // Issue
      if (issue_i) begin
        slot_valid_q[free_slot]  <= 1'b1;
        slot_id_q[free_slot]     <= req_id_o;
        slot_region_q[free_slot] <= req_region_i;
        slot_mask_q[free_slot]   <= req_mask_i;
        slot_addr_q[free_slot]   <= req_addr_i;
        busy_q[req_id_o]         <= 1'b1;
        if (b_busy && b_id_i == req_id_o) begin
          slot_order_q[free_slot] <= SlotW'(count_q[req_id_o] - CountW'(1));
          count_q[req_id_o]       <= count_q[req_id_o];
        end else begin
          slot_order_q[free_slot] <= SlotW'(count_q[req_id_o]);
          count_q[req_id_o]       <= count_q[req_id_o] + CountW'(1);
        end
        if (!busy_q[req_id_o]) begin
          age_q[req_id_o] <= '0;
        end
      end
    end
  end

  // A quarantined ID returns after as many B responses as it had writes.
  // This state survives a unit-only reset.
  always_ff @(posedge clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      quar_q <= '0;
      held_q <= '0;
    end else begin
      for (int i = 0; i < NumIds; i++) begin
        if (timeout_ids[i]) begin
          quar_q[i] <= 1'b1;
          held_q[i] <= count_q[i];
        end
      end
      if (b_valid_i && quar_q[b_id_i]) begin
        held_q[b_id_i] <= held_q[b_id_i] - CountW'(1);
        if (held_q[b_id_i] == CountW'(1)) begin
          quar_q[b_id_i] <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------

  always_comb begin
    quarantined_o = '0;
    for (int i = 0; i < NumIds; i++) begin
      quarantined_o = quarantined_o + CountW'(quar_q[i]);
    end
  end

  assign idle_o = !(|busy_q);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_issue_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> req_ok_o)
  else $error("write issued without an ID");

  a_busy_or_quarantined :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (busy_q & quar_q) == '0)
  else $error("write ID both busy and quarantined");

  a_chain_single_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> $countones(overlap_ids) <= 1)
  else $error("write sent while it overlaps writes on two IDs");

  // No ID leaves quarantine while BREADY is held, so every ID is reported
  // at most once in a hold and the hold ends within NumIds + 1 cycles
  logic                        b_hold_q;
  logic [$clog2(NumIds+2)-1:0] hold_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_hold_q      <= 1'b0;
      hold_cycles_q <= '0;
    end else begin
      b_hold_q      <= b_hold_o;
      hold_cycles_q <= b_hold_o ? hold_cycles_q + 1'b1 : '0;
    end
  end

  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_hold_q |-> !b_valid_i)
  else $error("B response taken while BREADY was held");

  a_hold_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_hold_o |-> 32'(hold_cycles_q) <= NumIds)
  else $error("BREADY held past %0d cycles", NumIds + 1);

  for (genvar i = 0; i < NumIds; i++) begin : gen_id_asserts
    a_w_before_b :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wcount_q[i] <= count_q[i])
    else $error("write ID %0d has more W bursts than writes", i);

    a_count_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q[i] == (count_q[i] != '0))
    else $error("write ID %0d busy flag and count disagree", i);
  end
`endif

endmodule

// ============================================================================
// ncv_mem_rd_ids.sv
// Read ID pool, kill drain, watchdog and quarantine
// ============================================================================

module ncv_mem_rd_ids
  import ncv_pkg::*;
#(
    parameter  int unsigned NumIds = NumReadIds,
    parameter  int unsigned RowW   = 6,
    localparam int unsigned IdW    = $clog2(NumIds),
    localparam int unsigned CountW = $clog2(NumIds + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic axi_rst_ni,

    // Allocation for one AR
    input  logic               alloc_valid_i,
    output logic               alloc_ready_o,
    output logic    [ IdW-1:0] alloc_id_o,
    input  logic    [RowW-1:0] alloc_row_i,
    input  rob_id_t            alloc_rob_id_i,

    // R beat accepted on the bus
    input logic           r_valid_i,
    input logic [IdW-1:0] r_id_i,
    input logic           r_last_i,

    // Beat for a live load and its buffer row
    output logic            deliver_valid_o,
    output logic [RowW-1:0] deliver_row_o,

    // Dropped beats that end a transaction
    output logic           late_o,
    output logic           unexpected_o,
    output logic [IdW-1:0] drop_id_o,

    // Watchdog expiry of a read still owned by a live load
    output logic               expire_valid_o,
    output logic    [ IdW-1:0] expire_id_o,
    output logic    [RowW-1:0] expire_row_o,
    output logic    [RowW-1:0] expire_next_o,
    output rob_id_t            expire_rob_id_o,

    input flush_t flush_i,
    input logic   epoch_i,

    // RREADY is held low while an expiry waits
    output logic r_hold_o,

    output logic [CountW-1:0] quarantined_o,
    output logic              idle_o
);

  // --------------------------------------------------------------------------
  // Per-ID state
  // --------------------------------------------------------------------------

  logic    [NumIds-1:0]           busy_q;
  logic    [NumIds-1:0]           busy_d;
  logic    [NumIds-1:0]           drain_q;
  logic    [NumIds-1:0]           drain_d;
  logic    [NumIds-1:0]           quar_q;
  logic    [NumIds-1:0]           quar_d;
  logic    [NumIds-1:0][RowW-1:0] row_q;
  logic    [NumIds-1:0][RowW-1:0] row_d;
  logic    [NumIds-1:0][RowW-1:0] next_q;
  logic    [NumIds-1:0][RowW-1:0] next_d;
  rob_id_t [NumIds-1:0]           rob_id_q;
  rob_id_t [NumIds-1:0]           rob_id_d;
  logic    [NumIds-1:0][     1:0] age_q;
  logic    [NumIds-1:0][     1:0] age_d;

  logic    [NumIds-1:0]           free;
  logic    [NumIds-1:0]           killed;
  logic    [NumIds-1:0]           expired;

  // --------------------------------------------------------------------------
  // Free ID selection
  // --------------------------------------------------------------------------

  always_comb begin
    free = ~(busy_q | drain_q | quar_q);
  end

  always_comb begin
    alloc_id_o = '0;
    for (int i = NumIds - 1; i >= 0; i--) begin
      if (free[i]) begin
        alloc_id_o = IdW'(i);
      end
    end
  end

  assign alloc_ready_o = |free;

  // Expired IDs wait here until reported
  localparam logic [1:0] AgeExpired = 2'd2;

  // --------------------------------------------------------------------------
  // Kill and expiry per ID
  // --------------------------------------------------------------------------

  always_comb begin
    for (int i = 0; i < NumIds; i++) begin
      killed[i] = busy_q[i] && flush_hits(flush_i, rob_id_q[i]);
      expired[i] = (busy_q[i] || drain_q[i]) && age_q[i] == AgeExpired
                   && !(r_valid_i && r_id_i == IdW'(i));
    end
  end

  // While a busy ID waits for its report, no beat is taken, so no ID is
  // freed and allocated again ahead of it and every ID is reported at most
  // once in that time. The hold is formed from registers only, because
  // RREADY goes straight to the port.
  always_comb begin
    r_hold_o = 1'b0;
    for (int i = 0; i < NumIds; i++) begin
      if (busy_q[i] && age_q[i] == AgeExpired) begin
        r_hold_o = 1'b1;
      end
    end
  end

  // Lowest busy expiry first
  // The pick tests every lower ID at once and selects with AND-OR, because
  // a borrow chain or a priority mux over 48 IDs is too slow. It ignores the
  // flush, which only decides whether the picked ID is reported. A killed ID
  // taken by the pick is quarantined without a report, so a live ID behind
  // it waits one cycle longer, and the flush compare stays off the select.
  logic [NumIds-1:0] busy_expired;
  logic [NumIds-1:0] expire_pick;

  always_comb begin
    busy_expired    = expired & busy_q;
    expire_id_o     = '0;
    expire_row_o    = '0;
    expire_next_o   = '0;
    expire_rob_id_o = '0;
    for (int i = 0; i < NumIds; i++) begin
      expire_pick[i]  = busy_expired[i] && !(|(busy_expired & NumIds'((64'(1) << i) - 64'(1))));
      expire_id_o     = expire_id_o | (expire_pick[i] ? IdW'(i) : '0);
      expire_row_o    = expire_row_o | (expire_pick[i] ? row_q[i] : '0);
      expire_next_o   = expire_next_o | (expire_pick[i] ? next_q[i] : '0);
      expire_rob_id_o = expire_rob_id_o | (expire_pick[i] ? rob_id_q[i] : '0);
    end
    expire_valid_o = |(expire_pick & ~killed);
  end

  // --------------------------------------------------------------------------
  // R beats
  // --------------------------------------------------------------------------

  logic r_busy;
  logic r_live;

  always_comb begin
    r_busy          = r_valid_i && busy_q[r_id_i];
    r_live          = r_busy && !killed[r_id_i];
    deliver_valid_o = r_live;
    deliver_row_o   = next_q[r_id_i];
    late_o          = r_valid_i && r_last_i && quar_q[r_id_i];
    unexpected_o    = r_valid_i && free[r_id_i];
    drop_id_o       = r_id_i;
  end

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------

  always_comb begin
    busy_d   = busy_q;
    drain_d  = drain_q;
    quar_d   = quar_q;
    row_d    = row_q;
    next_d   = next_q;
    rob_id_d = rob_id_q;
    age_d    = age_q;

    for (int i = 0; i < NumIds; i++) begin
      if (epoch_i && (busy_q[i] || drain_q[i]) && age_q[i] != AgeExpired) begin
        age_d[i] = age_q[i] + 2'd1;
      end

      if (expired[i] && (expire_pick[i] || killed[i] || !busy_q[i])) begin
        busy_d[i]  = 1'b0;
        drain_d[i] = 1'b0;
        quar_d[i]  = 1'b1;
      end
    end

    if (r_valid_i) begin
      if (busy_q[r_id_i]) begin
        next_d[r_id_i] = next_q[r_id_i] + RowW'(1);
      end
      if (r_last_i) begin
        busy_d[r_id_i]  = 1'b0;
        drain_d[r_id_i] = 1'b0;
        quar_d[r_id_i]  = 1'b0;
      end
    end

    // Draining is a busy ID whose owner has gone
    for (int i = 0; i < NumIds; i++) begin
      if (killed[i] && busy_d[i]) begin
        busy_d[i]  = 1'b0;
        drain_d[i] = 1'b1;
      end
    end

    if (alloc_valid_i && alloc_ready_o) begin
      busy_d[alloc_id_o]   = 1'b1;
      row_d[alloc_id_o]    = alloc_row_i;
      next_d[alloc_id_o]   = alloc_row_i;
      rob_id_d[alloc_id_o] = alloc_rob_id_i;
      age_d[alloc_id_o]    = '0;
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      drain_q  <= '0;
      row_q    <= '0;
      next_q   <= '0;
      rob_id_q <= '0;
      age_q    <= '0;
    end else begin
      busy_q   <= busy_d;
      drain_q  <= drain_d;
      row_q    <= row_d;
      next_q   <= next_d;
      rob_id_q <= rob_id_d;
      age_q    <= age_d;
    end
  end

  // Quarantine survives a unit-only reset, so a late response can never be
  // taken for a new transaction on a reused ID.
  always_ff @(posedge clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      quar_q <= '0;
    end else begin
      quar_q <= quar_d;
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

  assign idle_o = !(|busy_q) && !(|drain_q);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar i = 0; i < NumIds; i++) begin : gen_id_asserts
    a_one_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {busy_q[i], drain_q[i], quar_q[i]}
    ))
    else $error("read ID %0d in more than one state", i);
  end

  a_expire_lowest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      expire_pick == (busy_expired & ~(busy_expired - NumIds'(1))))
  else $error("read expiry pick is not the lowest busy expiry");

  // No ID is freed while RREADY is held, so every ID is reported at most
  // once in a hold. One beat taken before the hold may still arrive in its
  // first cycle.
  logic                        r_hold_q;
  logic [$clog2(NumIds+2)-1:0] hold_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_hold_q      <= 1'b0;
      hold_cycles_q <= '0;
    end else begin
      r_hold_q      <= r_hold_o;
      hold_cycles_q <= r_hold_o ? hold_cycles_q + 1'b1 : '0;
    end
  end

  a_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_hold_q && r_hold_o |-> !r_valid_i)
  else $error("R beat taken while RREADY was held");

  a_hold_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_hold_o |-> 32'(hold_cycles_q) <= NumIds)
  else $error("RREADY held past %0d cycles", NumIds + 1);

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> alloc_ready_o)
  else $error("read ID requested with the pool empty");
`endif

endmodule

// ============================================================================
// ncv_agu_miss.sv
// Parked TLB-miss bursts and the MMU port
// ============================================================================

module ncv_agu_miss
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
#(
    parameter int unsigned Slots     = 2,
    parameter type         mmu_req_t = ncv_mmu_req_t,
    parameter type         mmu_rsp_t = ncv_mmu_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Park a burst that missed
    input  logic                  park_valid_i,
    input  lsu_req_t              park_req_i,
    input  logic     [VaddrW-1:0] park_vaddr_i,
    output logic                  free_o,
    output logic                  live_o,
    output logic                  fault_o,

    // Translated or faulting burst toward the channel
    output logic     out_valid_o,
    output lsu_req_t out_req_o,
    input  logic     out_take_i,

    // Drop every parked burst of the current instruction
    input logic drop_i,

    // MMU
    output logic     mmu_req_valid_o,
    input  logic     mmu_req_ready_i,
    output mmu_req_t mmu_req_o,
    input  logic     mmu_rsp_valid_i,
    input  mmu_rsp_t mmu_rsp_i,
    input  logic     tlb_flush_i,

    // TLB fill
    output logic                  fill_valid_o,
    output logic       [VpnW-1:0] fill_vpn_o,
    output logic       [PpnW-1:0] fill_ppn_o,
    output page_size_e            fill_size_o,
    output logic                  fill_perm_r_o,
    output logic                  fill_perm_w_o
);

  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;

  typedef enum logic [1:0] {
    SlotIdle,
    SlotReq,
    SlotWait,
    SlotReady
  } slot_state_e;

  slot_state_e [Slots-1:0]           state_q;
  logic        [Slots-1:0]           dropped_q;
  logic        [Slots-1:0]           stale_q;
  lsu_req_t    [Slots-1:0]           req_q;
  logic        [Slots-1:0][VpnW-1:0] vpn_q;

  logic                              pres_valid_q;
  logic        [SlotW-1:0]           pres_slot_q;
  logic                              rsp_valid_q;
  mmu_rsp_t                          rsp_q;

  // --------------------------------------------------------------------------
  // Slot status
  // --------------------------------------------------------------------------

  logic        [Slots-1:0]           idle;
  logic        [Slots-1:0]           live;
  logic        [Slots-1:0]           ready;
  logic        [Slots-1:0]           faulted;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      idle[s]    = (state_q[s] == SlotIdle);
      live[s]    = !idle[s] && !dropped_q[s];
      ready[s]   = (state_q[s] == SlotReady) && !dropped_q[s];
      faulted[s] = ready[s] && req_q[s].fault;
    end
  end

  assign free_o  = |idle;
  assign live_o  = |live;
  assign fault_o = |faulted;

  // --------------------------------------------------------------------------
  // Park
  // --------------------------------------------------------------------------

  logic [SlotW-1:0] park_slot;

  always_comb begin
    park_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (idle[s]) park_slot = SlotW'(s);
    end
  end

  // --------------------------------------------------------------------------
  // MMU request
  // --------------------------------------------------------------------------

  // A presented request keeps its slot until the MMU takes it, even when
  // the burst has been dropped since, because the payload must not change
  // under valid.
  logic [SlotW-1:0] req_slot;
  logic             req_any;
  logic             req_fire;

  always_comb begin
    req_any  = 1'b0;
    req_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (state_q[s] == SlotReq) begin
        req_any  = 1'b1;
        req_slot = SlotW'(s);
      end
    end
    if (pres_valid_q) req_slot = pres_slot_q;
  end

  assign mmu_req_valid_o = req_any;
  assign req_fire        = req_any && mmu_req_ready_i;

  always_comb begin
    mmu_req_o       = '0;
    mmu_req_o.vpn   = vpn_q[req_slot];
    mmu_req_o.store = req_q[req_slot].is_store;
    mmu_req_o.slot  = req_slot;
  end

  // --------------------------------------------------------------------------
  // MMU response
  // --------------------------------------------------------------------------

  // Responses are registered before use to keep the port off the fill path
  logic       [SlotW-1:0] rsp_slot;
  logic                   rsp_use;
  logic                   rsp_perm_ok;
  logic                   rsp_fault;
  exc_cause_e             rsp_cause;
  logic       [ PpnW-1:0] rsp_ppn;
  logic                   rsp_store;
  logic       [ PpnW-1:0] rsp_keep;

  assign rsp_slot    = SlotW'(rsp_q.slot);
  assign rsp_use     = rsp_valid_q && !dropped_q[rsp_slot];
  assign rsp_store   = req_q[rsp_slot].is_store;
  assign rsp_perm_ok = rsp_store ? rsp_q.perm_w : rsp_q.perm_r;

  always_comb begin
    rsp_fault = 1'b1;
    if (rsp_q.fault == MmuAccessFault) begin
      rsp_cause = rsp_store ? CauseStoreAccess : CauseLoadAccess;
    end else if (rsp_q.fault == MmuPageFault || !rsp_perm_ok) begin
      rsp_cause = rsp_store ? CauseStorePageFault : CauseLoadPageFault;
    end else begin
      rsp_fault = 1'b0;
      rsp_cause = CauseNone;
    end
  end

  always_comb begin
    case (rsp_q.size)
      Page2M:  rsp_keep = {{(PpnW - 9) {1'b1}}, 9'd0};
      Page1G:  rsp_keep = {{(PpnW - 18) {1'b1}}, 18'd0};
      default: rsp_keep = '1;
    endcase
    rsp_ppn = (rsp_q.ppn & rsp_keep) | (vpn_q[rsp_slot][PpnW-1:0] & ~rsp_keep);
  end

  // A page fault is never entered, and neither is a response to a request
  // the MMU took before a TLB flush
  assign fill_valid_o  = rsp_use && (rsp_q.fault == MmuOk) && !stale_q[rsp_slot] && !tlb_flush_i;
  assign fill_vpn_o    = vpn_q[rsp_slot];
  assign fill_ppn_o    = rsp_q.ppn;
  assign fill_size_o   = rsp_q.size;
  assign fill_perm_r_o = rsp_q.perm_r;
  assign fill_perm_w_o = rsp_q.perm_w;

  // --------------------------------------------------------------------------
  // Output order
  // --------------------------------------------------------------------------

  // A faulting burst waits for every lower live burst, because no request
  // may follow a fault. A translated burst waits only behind a lower known
  // fault, which would drop it anyway. The lowest eligible burst goes first.
  logic [Slots-1:0] eligible;
  logic [SlotW-1:0] out_slot;

  // Strided and indexed requests all carry a zero offset and are ordered
  // by their first element piece instead
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic lower(lsu_req_t a, lsu_req_t b);
    return (a.reg_offset < b.reg_offset)
        || (a.reg_offset == b.reg_offset && {a.elem_first, a.piece} < {b.elem_first, b.piece});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      eligible[s] = ready[s];
      for (int t = 0; t < Slots; t++) begin
        if (t != s && live[t] && lower(req_q[t], req_q[s]) && (faulted[s] || faulted[t])) begin
          eligible[s] = 1'b0;
        end
      end
    end
    out_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (eligible[s] && (!eligible[out_slot] || !lower(req_q[out_slot], req_q[s]))) begin
        out_slot = SlotW'(s);
      end
    end
  end

  assign out_valid_o = |eligible;
  assign out_req_o   = req_q[out_slot];

  // --------------------------------------------------------------------------
  // Slot state
  // --------------------------------------------------------------------------

  slot_state_e [Slots-1:0] state_d;
  logic        [Slots-1:0] dropped_d;
  logic        [Slots-1:0] stale_d;
  logic                    drop_rest;
  logic                    kill;

  assign drop_rest = out_take_i && req_q[out_slot].fault;

  // Bursts above a sent fault and every burst of a flushed instruction are
  // dropped. One whose MMU request is out stays busy until its response.
  always_comb begin
    state_d   = state_q;
    dropped_d = dropped_q;
    stale_d   = stale_q;
    for (int s = 0; s < Slots; s++) begin
      kill = drop_i || (drop_rest && (SlotW'(s) != out_slot));

      if (tlb_flush_i && (state_q[s] == SlotWait)) begin
        stale_d[s] = 1'b1;
      end
      if (req_fire && (req_slot == SlotW'(s))) begin
        state_d[s] = SlotWait;
        stale_d[s] = tlb_flush_i;
      end
      if (rsp_valid_q && (rsp_slot == SlotW'(s))) begin
        state_d[s]   = dropped_q[s] ? SlotIdle : SlotReady;
        dropped_d[s] = 1'b0;
      end
      if (out_take_i && (out_slot == SlotW'(s))) begin
        state_d[s] = SlotIdle;
      end

      if (kill) begin
        if (state_d[s] == SlotReady) begin
          state_d[s] = SlotIdle;
        end else if (state_d[s] != SlotIdle) begin
          dropped_d[s] = 1'b1;
        end
      end

      if (park_valid_i && (park_slot == SlotW'(s))) begin
        state_d[s]   = SlotReq;
        dropped_d[s] = 1'b0;
        stale_d[s]   = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= '{default: SlotIdle};
      dropped_q    <= '0;
      stale_q      <= '0;
      pres_valid_q <= 1'b0;
      pres_slot_q  <= '0;
      rsp_valid_q  <= 1'b0;
    end else begin
      state_q      <= state_d;
      dropped_q    <= dropped_d;
      stale_q      <= stale_d;
      pres_valid_q <= req_any && !mmu_req_ready_i;
      pres_slot_q  <= req_slot;
      rsp_valid_q  <= mmu_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mmu_rsp_valid_i) begin
      rsp_q <= mmu_rsp_i;
    end
    if (park_valid_i) begin
      req_q[park_slot]             <= park_req_i;
      req_q[park_slot].paddr       <= '0;
      req_q[park_slot].paddr[11:0] <= park_vaddr_i[11:0];
      vpn_q[park_slot]             <= park_vaddr_i[VaddrW-1:PageOffsetW];
    end
    if (rsp_use) begin
      req_q[rsp_slot].fault <= rsp_fault;
      req_q[rsp_slot].cause <= rsp_cause;
      req_q[rsp_slot].paddr <= {rsp_ppn, req_q[rsp_slot].paddr[PageOffsetW-1:0]};
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */

  park_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) park_valid_i |-> free_o);

  take_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_take_i |-> out_valid_o);

  rsp_waiting_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_q |-> state_q[rsp_slot] == SlotWait);

  rsp_slot_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mmu_rsp_valid_i |-> 32'(mmu_rsp_i.slot) < Slots);

  mmu_req_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mmu_req_valid_o && !mmu_req_ready_i |=> mmu_req_valid_o && $stable(
      mmu_req_o
  ));

  for (genvar s = 0; s < Slots; s++) begin : g_slot_sva
    dropped_pending_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dropped_q[s] |-> state_q[s] inside {SlotReq, SlotWait});
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

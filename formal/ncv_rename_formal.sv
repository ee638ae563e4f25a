// ============================================================================
// ncv_rename_formal.sv
// Reduced rename with a bare ROB for register proofs
// ============================================================================

module ncv_rename_formal
  import ncv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     uop_valid_i,
    input fu_e                      uop_fu_i,
    input logic                     uop_illegal_i,
    input logic                     uop_no_exec_i,
    input logic                     uop_vd_write_i,
    input areg_t                    uop_vs1_base_i,
    input areg_t                    uop_vs2_base_i,
    input areg_t                    uop_vd_base_i,
    input logic     [          2:0] uop_vd_emul_i,
    input logic     [          2:0] uop_nf_i,
    input tag_set_t                 uop_tags_i,
    input logic     [NumQueues-1:0] queue_ready_i,

    input logic commit_i,
    input logic commit_trap_i,
    input logic kill_valid_i,
    input logic kill_all_i,
    input tag_t kill_tag_i,
    input logic resolve_valid_i,
    input tag_t resolve_tag_i
);

  // Four architectural and eight physical registers and two checkpoints,
  // so every list wraps within a few commits
  localparam ncv_cfg_t FormalCfg = '{
      vlen: NcvCfg.vlen,
      elen: NcvCfg.elen,
      lanes: NcvCfg.lanes,
      xlen: NcvCfg.xlen,
      arch_regs: 4,
      phys_regs: 8,
      rob_entries: NcvCfg.rob_entries,
      checkpoints: 2,
      issue_queues: NcvCfg.issue_queues,
      queue_entries: NcvCfg.queue_entries,
      read_ids: NcvCfg.read_ids,
      write_ids: NcvCfg.write_ids,
      tlb_entries: NcvCfg.tlb_entries,
      tlb_misses: NcvCfg.tlb_misses,
      load_beats: NcvCfg.load_beats,
      store_beats: NcvCfg.store_beats,
      store_addr_entries: NcvCfg.store_addr_entries,
      paddr_width: NcvCfg.paddr_width,
      vaddr_width: NcvCfg.vaddr_width,
      axi_data_width: NcvCfg.axi_data_width,
      stream_beats: NcvCfg.stream_beats,
      sequencer_slots: NcvCfg.sequencer_slots
  };

  localparam int unsigned NumArch = FormalCfg.arch_regs;
  localparam int unsigned NumPhys = FormalCfg.phys_regs;
  localparam int unsigned NumCkpt = FormalCfg.checkpoints;
  localparam int unsigned ListDepth = NumPhys / 2;
  localparam int unsigned ArchW = $clog2(NumArch);
  localparam int unsigned RowW = $clog2(ListDepth);
  localparam int unsigned PtrW = RowW + 1;

  // Fields that renaming never looks at are held at zero
  uop_t uop;

  always_comb begin
    uop          = '0;
    uop.fu       = uop_fu_i;
    uop.illegal  = uop_illegal_i;
    uop.no_exec  = uop_no_exec_i;
    uop.vd_write = uop_vd_write_i;
    uop.vs1.base = uop_vs1_base_i;
    uop.vs2.base = uop_vs2_base_i;
    uop.vd.base  = uop_vd_base_i;
    uop.vd.emul  = uop_vd_emul_i;
    uop.mem.nf   = uop_nf_i;
    uop.tags     = uop_tags_i;
  end

  logic                            uop_ready;
  logic                            rob_alloc_valid;
  logic                            rob_alloc_ready;
  rob_alloc_t                      rob_alloc;
  rob_id_t                         rob_tail_id;
  logic                            issue_valid;
  ruop_t                           issue_uop;
  logic       [   NumPhysRegs-1:0] preg_alloc;
  tag_set_t                        ckpt_valid;
  rob_id_t    [NumCheckpoints-1:0] ckpt_rob_id;
  commit_t                         commit_q;

  ncv_rename #(
      .Cfg(FormalCfg)
  ) u_rename (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .uop_valid_i      (uop_valid_i),
      .uop_ready_o      (uop_ready),
      .uop_i            (uop),
      .rob_alloc_valid_o(rob_alloc_valid),
      .rob_alloc_ready_i(rob_alloc_ready),
      .rob_alloc_o      (rob_alloc),
      .rob_tail_id_i    (rob_tail_id),
      .issue_valid_o    (issue_valid),
      .queue_ready_i    (queue_ready_i),
      .issue_uop_o      (issue_uop),
      .preg_alloc_o     (preg_alloc),
      .kill_valid_i     (kill_valid_i),
      .kill_all_i       (kill_all_i),
      .kill_tag_i       (kill_tag_i),
      .resolve_valid_i  (resolve_valid_i),
      .resolve_tag_i    (resolve_tag_i),
      .ckpt_valid_o     (ckpt_valid),
      .ckpt_rob_id_o    (ckpt_rob_id),
      .commit_i         (commit_q)
  );

  // --------------------------------------------------------------------------
  // Bare ROB
  // --------------------------------------------------------------------------

  // Allocation, commit and discard follow ncv_rob, without reporting. The
  // host may commit any entry it holds, and a trap commit discards the
  // younger ones, so commits reach rename two cycles after allocation.
  localparam int unsigned Entries = 4;

  typedef logic [$clog2(Entries)-1:0] slot_t;

  rob_alloc_t [Entries-1:0] entry_q;
  rob_id_t                  head_q;
  rob_id_t                  tail_q;
  rob_id_t                  tail_d;
  rob_id_t                  head_next;
  rob_id_t                  count;
  rob_id_t                  kill_id;
  logic                     kill_live;
  logic                     discard_all;

  assign count           = tail_q - head_q;
  assign rob_alloc_ready = count < rob_id_t'(Entries);
  assign rob_tail_id     = tail_q;
  assign head_next       = commit_i ? head_q + rob_id_t'(1) : head_q;
  assign kill_id         = ckpt_rob_id[kill_tag_i];
  assign kill_live       = rob_id_t'(kill_id - head_next) < rob_id_t'(tail_q - head_next);
  assign discard_all     = (commit_i && commit_trap_i) || (kill_valid_i && kill_all_i);

  always_comb begin
    tail_d = tail_q;
    if (discard_all) begin
      tail_d = head_next;
    end else if (kill_valid_i && ckpt_valid[kill_tag_i] && kill_live) begin
      tail_d = kill_id;
    end else if (rob_alloc_valid) begin
      tail_d = tail_q + rob_id_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      tail_q   <= '0;
      commit_q <= '0;
    end else begin
      head_q            <= head_next;
      tail_q            <= tail_d;

      commit_q          <= '0;
      commit_q.valid    <= commit_i;
      commit_q.rob_id   <= head_q;
      commit_q.flush    <= commit_trap_i;
      commit_q.vd_base  <= entry_q[slot_t'(head_q)].vd_base;
      commit_q.vd_nregs <= entry_q[slot_t'(head_q)].vd_nregs;
      commit_q.vd_new   <= entry_q[slot_t'(head_q)].vd_new;
      commit_q.vd_old   <= entry_q[slot_t'(head_q)].vd_old;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rob_alloc_valid) begin
      entry_q[slot_t'(tail_q)] <= rob_alloc;
    end
  end

  // Host rules: commit only what the ROB holds, never the opener of an open
  // checkpoint unless its tag resolves in the same cycle, and never resolve
  // and kill one tag at once
  logic commit_opener;

  always_comb begin
    commit_opener = 1'b0;
    for (int ckpt = 0; ckpt < NumCheckpoints; ckpt++) begin
      if (ckpt_valid[ckpt] && ckpt_rob_id[ckpt] == head_q &&
          !(resolve_valid_i && resolve_tag_i == tag_t'(ckpt))) begin
        commit_opener = 1'b1;
      end
    end
  end

  assume property (@(posedge clk_i) !commit_i || (count != '0 && !commit_opener));
  assume property (@(posedge clk_i)
                   !(kill_valid_i && !kill_all_i && resolve_valid_i && resolve_tag_i == kill_tag_i));

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Tags within the reduced checkpoint count, groups within the reduced
  // register file
  assume property (@(posedge clk_i) kill_tag_i < tag_t'(FormalCfg.checkpoints));
  assume property (@(posedge clk_i) resolve_tag_i < tag_t'(FormalCfg.checkpoints));
  assume property (@(posedge clk_i) uop_vd_nregs(uop) <= 4'(FormalCfg.arch_regs));

  // ==========================================================================
  // Ownership invariants
  // ==========================================================================

  typedef logic [ArchW-1:0] arch_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [NumPhys-1:0] preg_set_t;
  typedef preg_t [NumArch-1:0] map_t;
  typedef row_t [ListDepth-1:0] rows_t;

  // Rename state before or after one instruction: map, registers awaiting
  // release and the head of each free list
  typedef struct packed {
    map_t      map;
    preg_set_t pending;
    ptr_t      head_even;
    ptr_t      head_odd;
  } owner_state_t;

  ptr_t         commit_head_even;
  ptr_t         commit_head_odd;
  ptr_t         tail_even;
  ptr_t         tail_odd;
  rows_t        rows_even;
  rows_t        rows_odd;
  owner_state_t retire_state;
  owner_state_t spec_state;
  preg_set_t    released;

  assign commit_head_even = u_rename.u_free_even.commit_head_q;
  assign commit_head_odd  = u_rename.u_free_odd.commit_head_q;
  assign tail_even        = u_rename.u_free_even.tail_q;
  assign tail_odd         = u_rename.u_free_odd.tail_q;
  assign rows_even        = u_rename.u_free_even.entry_q;
  assign rows_odd         = u_rename.u_free_odd.entry_q;

  assign retire_state = '{
          map: u_rename.retire_map_q,
          pending: '0,
          head_even: commit_head_even,
          head_odd: commit_head_odd
      };

  assign spec_state = '{
          map: u_rename.map_q,
          pending: u_rename.pending_q,
          head_even: u_rename.u_free_even.head_q,
          head_odd: u_rename.u_free_odd.head_q
      };

  always_comb begin
    released = '0;
    for (int slot = 0; slot < NumArch; slot++) begin
      if (commit_q.valid && 4'(slot) < commit_q.vd_nregs) begin
        released[commit_q.vd_old[slot]] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Instructions in flight as rename sees them
  // --------------------------------------------------------------------------

  // Rename lets go of an instruction one cycle after the ROB commits it,
  // and after a trap or kill-all it restores one cycle after the ROB has
  // emptied. The rename tail therefore follows rename's own restores, and
  // the oldest instruction in flight is the commit on its way. Its ROB slot
  // is not written again before rename has taken the commit.
  rob_id_t rename_head;
  rob_id_t rename_tail_q;
  rob_id_t rename_tail_d;
  rob_id_t flight_count;

  assign rename_head  = head_q - rob_id_t'(commit_q.valid);
  assign flight_count = rename_tail_q - rename_head;

  always_comb begin
    rename_tail_d = rename_tail_q;
    if (u_rename.restore_retire) begin
      rename_tail_d = tail_d;
    end else if (u_rename.restore_ckpt) begin
      rename_tail_d = kill_id;
    end else if (rob_alloc_valid) begin
      rename_tail_d = rename_tail_q + rob_id_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rename_tail_q <= '0;
    end else begin
      rename_tail_q <= rename_tail_d;
    end
  end

  // --------------------------------------------------------------------------
  // Snapshot per ROB slot
  // --------------------------------------------------------------------------

  // Each slot keeps the rename state seen by its instruction, as a
  // checkpoint would. The invariants then link neighbours only, which the
  // solvers prove far more easily than a replay of the whole window.
  owner_state_t [Entries-1:0] snap_q;

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Entries; slot++) begin
      snap_q[slot].pending <= snap_q[slot].pending & ~released;
    end
    if (rob_alloc_valid) begin
      snap_q[slot_t'(tail_q)]         <= spec_state;
      snap_q[slot_t'(tail_q)].pending <= spec_state.pending & ~released;
    end
  end

  // State after one instruction, and whether its old registers are the
  // mapping before it and its new ones the next rows of the lists
  typedef struct packed {
    owner_state_t state;
    logic         sound;
  } applied_t;

  function automatic applied_t apply_entry(owner_state_t prior, rob_alloc_t entry,
                                           rows_t rows_even, rows_t rows_odd);
    applied_t applied;
    ptr_t     even_rank;
    ptr_t     odd_rank;

    applied.state = prior;
    applied.sound = entry.vd_nregs <= 4'(NumArch);
    even_rank     = '0;
    odd_rank      = '0;

    for (int reg_slot = 0; reg_slot < NumArch; reg_slot++) begin
      if (4'(reg_slot) < entry.vd_nregs) begin
        arch_t areg;
        preg_t old_preg;
        preg_t new_preg;
        areg     = arch_t'(entry.vd_base) + arch_t'(reg_slot);
        old_preg = entry.vd_old[reg_slot];
        new_preg = entry.vd_new[reg_slot];

        if (old_preg != prior.map[areg] || new_preg >= preg_t'(NumPhys)) begin
          applied.sound = 1'b0;
        end
        if (new_preg[0]) begin
          if (rows_odd[row_t'(prior.head_odd + odd_rank)] != row_t'(new_preg >> 1)) begin
            applied.sound = 1'b0;
          end
          odd_rank = odd_rank + ptr_t'(1);
        end else begin
          if (rows_even[row_t'(prior.head_even + even_rank)] != row_t'(new_preg >> 1)) begin
            applied.sound = 1'b0;
          end
          even_rank = even_rank + ptr_t'(1);
        end

        applied.state.map[areg]         = new_preg;
        applied.state.pending[old_preg] = 1'b1;
      end
    end

    applied.state.head_even = prior.head_even + even_rank;
    applied.state.head_odd  = prior.head_odd + odd_rank;
    return applied;
  endfunction

  owner_state_t [Entries-1:0] after;
  logic         [Entries-1:0] entry_sound;
  applied_t                   renamed;
  logic                       rename_sound;

  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      applied_t applied;
      applied           = apply_entry(snap_q[slot], entry_q[slot], rows_even, rows_odd);
      after[slot]       = applied.state;
      entry_sound[slot] = applied.sound;
    end
  end

  // The instruction renamed in this cycle moves rename to its own after
  // state. Checked here, the allocation split needs no proof across cycles.
  assign renamed = apply_entry(spec_state, rob_alloc, rows_even, rows_odd);
  assign rename_sound = !rob_alloc_valid ||
                        (renamed.sound &&
                         renamed.state.map == u_rename.map_d &&
                         (renamed.state.pending & ~released) == u_rename.pending_d &&
                         renamed.state.head_even == u_rename.u_free_even.head_d &&
                         renamed.state.head_odd == u_rename.u_free_odd.head_d);

  // --------------------------------------------------------------------------
  // Partition of a rename state
  // --------------------------------------------------------------------------

  // Every register is in the map, awaits release or lies between the head
  // and the tail of its list, exactly once. The free count of each list is
  // spelt out because deriving it from the sets is a pigeonhole argument,
  // which the solvers handle badly.
  function automatic logic rows_distinct(rows_t rows, ptr_t first, ptr_t last);
    logic distinct;
    distinct = 1'b1;
    for (int one = 0; one < ListDepth; one++) begin
      for (int two = one + 1; two < ListDepth; two++) begin
        if ({1'b0, row_t'(one) - first[RowW-1:0]} < ptr_t'(last - first) &&
            {1'b0, row_t'(two) - first[RowW-1:0]} < ptr_t'(last - first) &&
            rows[one] == rows[two]) begin
          distinct = 1'b0;
        end
      end
    end
    return distinct;
  endfunction

  function automatic preg_set_t rows_set(rows_t rows, ptr_t first, ptr_t last, logic parity);
    preg_set_t set;
    set = '0;
    for (int index = 0; index < ListDepth; index++) begin
      if ({1'b0, row_t'(index) - first[RowW-1:0]} < ptr_t'(last - first)) begin
        set[{rows[index], parity}] = 1'b1;
      end
    end
    return set;
  endfunction

  function automatic logic partitioned(owner_state_t state, rows_t rows_even, rows_t rows_odd,
                                       ptr_t commit_head_even, ptr_t commit_head_odd,
                                       ptr_t tail_even, ptr_t tail_odd);
    logic      sound;
    preg_set_t free_set;
    preg_set_t mapped_set;
    ptr_t      held_even;
    ptr_t      held_odd;

    sound      = 1'b1;
    mapped_set = '0;
    held_even  = '0;
    held_odd   = '0;
    for (int areg = 0; areg < NumArch; areg++) begin
      if (state.map[areg] >= preg_t'(NumPhys)) begin
        sound = 1'b0;
      end
      for (int other = areg + 1; other < NumArch; other++) begin
        if (state.map[areg] == state.map[other]) begin
          sound = 1'b0;
        end
      end
      mapped_set[state.map[areg]] = 1'b1;
      held_even = held_even + ptr_t'(!state.map[areg][0]);
      held_odd  = held_odd + ptr_t'(state.map[areg][0]);
    end
    for (int row = 0; row < ListDepth; row++) begin
      held_even = held_even + ptr_t'(state.pending[2*row]);
      held_odd  = held_odd + ptr_t'(state.pending[2*row+1]);
    end

    free_set = rows_set(rows_even, state.head_even, tail_even, 1'b0) |
               rows_set(rows_odd, state.head_odd, tail_odd, 1'b1);

    return sound &&
           ptr_t'(state.head_even - commit_head_even) <= ptr_t'(tail_even - commit_head_even) &&
           ptr_t'(state.head_odd - commit_head_odd) <= ptr_t'(tail_odd - commit_head_odd) &&
           ptr_t'(tail_even - state.head_even) == ptr_t'(ListDepth) - held_even &&
           ptr_t'(tail_odd - state.head_odd) == ptr_t'(ListDepth) - held_odd &&
           (free_set & mapped_set) == '0 &&
           (free_set & state.pending) == '0 &&
           (mapped_set & state.pending) == '0 &&
           (free_set | mapped_set | state.pending) == '1;
  endfunction

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------

  logic                 rob_matches;
  logic                 lists_distinct;
  logic                 retire_partitioned;
  logic                 spec_partitioned;
  logic                 chain_first;
  logic [  Entries-1:0] chain_link;
  logic [  Entries-1:0] flight_partitioned;
  logic [  Entries-1:0] flight_sound;
  logic [  Entries-1:0] flight_nested;
  logic [  NumCkpt-1:0] ckpt_matches;

  // The ROB empties at a trap or kill-all, and rename follows a cycle later.
  // A kill-all also stalls rename in the cycle after it.
  assign rob_matches =
      (!u_rename.kill_all_seen_q || u_rename.kill_seen_q) &&
      count <= rob_id_t'(Entries) &&
      flight_count <= rob_id_t'(Entries) &&
      (u_rename.restore_retire ? tail_q == head_q : tail_q == rename_tail_q) &&
      (!commit_q.valid ||
       (flight_count != '0 &&
        commit_q.rob_id == rename_head &&
        commit_q.vd_base == entry_q[slot_t'(rename_head)].vd_base &&
        commit_q.vd_nregs == entry_q[slot_t'(rename_head)].vd_nregs &&
        commit_q.vd_new == entry_q[slot_t'(rename_head)].vd_new &&
        commit_q.vd_old == entry_q[slot_t'(rename_head)].vd_old));

  assign lists_distinct = rows_distinct(rows_even, commit_head_even, tail_even) &&
                          rows_distinct(rows_odd, commit_head_odd, tail_odd);

  assign retire_partitioned = partitioned(retire_state, rows_even, rows_odd, commit_head_even,
                                          commit_head_odd, tail_even, tail_odd);
  assign spec_partitioned = partitioned(spec_state, rows_even, rows_odd, commit_head_even,
                                        commit_head_odd, tail_even, tail_odd);

  // The oldest slot starts from the retirement state, each slot ends where
  // the next one starts, and the youngest ends at the speculative state
  assign chain_first = flight_count == '0 ? spec_state == retire_state :
                                            snap_q[slot_t'(rename_head)] == retire_state;

  // Checks are kept per ROB slot rather than per position in flight, so a
  // commit leaves every other slot's check unchanged
  slot_t [Entries-1:0] position;
  logic  [Entries-1:0] in_flight;

  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      position[slot]  = slot_t'(slot) - slot_t'(rename_head);
      in_flight[slot] = rob_id_t'(position[slot]) < flight_count;
    end
  end

  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      slot_t next_slot;
      logic  youngest;
      next_slot                = slot_t'(slot + 1);
      youngest                 = rob_id_t'(position[slot]) + rob_id_t'(1) == flight_count;
      chain_link[slot]         = !in_flight[slot] ||
          (youngest ? spec_state == after[slot] : snap_q[next_slot] == after[slot]);
      flight_partitioned[slot] = !in_flight[slot] ||
          partitioned(snap_q[slot], rows_even, rows_odd, commit_head_even, commit_head_odd,
                      tail_even, tail_odd);
      flight_sound[slot]       = !in_flight[slot] || entry_sound[slot];
    end
  end

  // The old registers of every instruction await release until it commits,
  // so they are in the pending set of every younger snapshot. This follows
  // from the links, but only through the whole chain.
  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      flight_nested[slot] = !in_flight[slot] ||
                            (after[slot].pending & ~spec_state.pending) == '0;
      for (int younger = 0; younger < Entries; younger++) begin
        if (in_flight[slot] && in_flight[younger] && position[younger] > position[slot] &&
            (after[slot].pending & ~snap_q[younger].pending) != '0) begin
          flight_nested[slot] = 1'b0;
        end
      end
    end
  end

  // A checkpoint holds the snapshot of its opener, which is in flight and
  // is not the commit on its way
  always_comb begin
    for (int ckpt = 0; ckpt < NumCkpt; ckpt++) begin
      rob_id_t position;
      slot_t   slot;
      position           = u_rename.ckpt_rob_id_q[ckpt] - rename_head;
      slot               = slot_t'(u_rename.ckpt_rob_id_q[ckpt]);
      ckpt_matches[ckpt] = !u_rename.ckpt_valid_q[ckpt] ||
          (position < flight_count &&
           !(commit_q.valid && position == '0) &&
           u_rename.ckpt_map_q[ckpt] == snap_q[slot].map &&
           u_rename.ckpt_pending_q[ckpt] == snap_q[slot].pending &&
           u_rename.ckpt_head_even_q[ckpt] == snap_q[slot].head_even &&
           u_rename.ckpt_head_odd_q[ckpt] == snap_q[slot].head_odd);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifdef FORMAL
  // Each task of rename_freelist.sby asserts one group and assumes every
  // other group as it held a cycle earlier. Together the tasks give the
  // induction step for the whole invariant, and each query stays small.
  // Group NumGroups is the RTL's own assertions, which the other tasks drop.
  // The partition of the snapshots is the largest query, so it has one
  // group per ROB slot.
  localparam int unsigned NumGroups = 5 + Entries;
  localparam int unsigned ProofGroup = `NCV_PROOF_GROUP;

  logic [NumGroups-1:0] group_holds;
  logic [NumGroups-1:0] group_held_q = '1;

  assign group_holds[0] = rob_matches && lists_distinct && chain_first && (&ckpt_matches);
  assign group_holds[1] = retire_partitioned;
  assign group_holds[2] = spec_partitioned;
  assign group_holds[3] = &chain_link;
  assign group_holds[4] = (&flight_sound) && (&flight_nested) && rename_sound;

  for (genvar slot = 0; slot < Entries; slot++) begin : gen_flight_groups
    assign group_holds[5+slot] = flight_partitioned[slot];
  end

  always_ff @(posedge clk_i) begin
    group_held_q <= rst_ni ? group_holds : '1;
  end

  // Immediate assertions hold in the cycle they describe. The assumptions
  // are not gated by the reset of their own cycle, because the clocked RTL
  // assertions check the cycle before it.
  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      if (group == ProofGroup) begin
        if (rst_ni) begin
          assert (group_holds[group]);
        end
      end else begin
        assume (group_held_q[group]);
      end
    end
  end
`else
  // Concurrent form for simulation
  a_rob_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rob_matches);
  a_lists_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lists_distinct);
  a_retire_partitioned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_partitioned);
  a_spec_partitioned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spec_partitioned);
  a_chain_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_first);
  a_rename_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rename_sound);

  for (genvar slot = 0; slot < Entries; slot++) begin : gen_slot_checks
    a_chain_link :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight[slot] |-> chain_link[slot]);
    a_flight_partitioned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     in_flight[slot] |-> flight_partitioned[slot]);
    a_flight_sound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight[slot] |-> flight_sound[slot]);
    a_flight_nested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight[slot] |-> flight_nested[slot]);
  end

  for (genvar ckpt = 0; ckpt < NumCkpt; ckpt++) begin : gen_ckpt_checks
    a_ckpt_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     u_rename.ckpt_valid_q[ckpt] |-> ckpt_matches[ckpt]);
  end
`endif

endmodule

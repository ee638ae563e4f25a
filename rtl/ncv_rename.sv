// ============================================================================
// ncv_rename.sv
// Group-aware register renaming with checkpoints
// ============================================================================

module ncv_rename
  import ncv_pkg::*;
#(
    parameter ncv_cfg_t Cfg = NcvCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Decoded micro-op from dispatch
    input  logic uop_valid_i,
    output logic uop_ready_o,
    input  uop_t uop_i,

    // ROB allocation
    output logic       rob_alloc_valid_o,
    input  logic       rob_alloc_ready_i,
    output rob_alloc_t rob_alloc_o,
    input  rob_id_t    rob_tail_id_i,

    // Issue queue entry
    output logic                    issue_valid_o,
    input  logic  [  NumQueues-1:0] queue_ready_i,
    output ruop_t                   issue_uop_o,
    output logic  [NumPhysRegs-1:0] preg_alloc_o,

    // Host kill and resolve
    input logic kill_valid_i,
    input logic kill_all_i,
    input tag_t kill_tag_i,
    input logic resolve_valid_i,
    input tag_t resolve_tag_i,

    // Checkpoint state
    output tag_set_t                      ckpt_valid_o,
    output rob_id_t  [NumCheckpoints-1:0] ckpt_rob_id_o,

    // Commit from the ROB
    input commit_t commit_i
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  // A reduced configuration (fewer registers or checkpoints) is accepted for
  // the formal proofs. The ports keep the package widths.
  localparam int unsigned NumArch = Cfg.arch_regs;
  localparam int unsigned NumPhys = Cfg.phys_regs;
  localparam int unsigned NumCkpt = Cfg.checkpoints;
  localparam int unsigned ArchW = $clog2(NumArch);
  localparam int unsigned ListDepth = NumPhys / 2;
  localparam int unsigned RowW = $clog2(ListDepth);
  localparam int unsigned PtrW = RowW + 1;
  localparam int unsigned CountW = $clog2(MaxGroup + 1);
  localparam int unsigned InitFree = (NumPhys - NumArch) / 2;
  localparam int unsigned CkptW = $clog2(NumCkpt);

  typedef logic [ArchW-1:0] arch_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;
  typedef preg_t [NumArch-1:0] map_t;
  typedef logic [NumCkpt-1:0] ckpt_mask_t;
  typedef logic [CkptW-1:0] ckpt_idx_t;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  map_t                     map_q;
  map_t                     map_d;
  map_t                     retire_map_q;
  map_t                     retire_map_d;

  map_t       [NumCkpt-1:0] ckpt_map_q;
  ptr_t       [NumCkpt-1:0] ckpt_head_even_q;
  ptr_t       [NumCkpt-1:0] ckpt_head_odd_q;
  rob_id_t    [NumCkpt-1:0] ckpt_rob_id_q;
  ckpt_mask_t               ckpt_valid_q;
  ckpt_mask_t               ckpt_valid_d;

  logic                     kill_seen_q;
  logic                     kill_all_seen_q;
  ckpt_idx_t                kill_index;

  assign kill_index = ckpt_idx_t'(kill_tag_i);

  // --------------------------------------------------------------------------
  // Free lists
  // --------------------------------------------------------------------------

  ptr_t                   free_even;
  ptr_t                   free_odd;
  ptr_t                   head_even;
  ptr_t                   head_odd;
  row_t   [ MaxGroup-1:0] pop_row_even;
  row_t   [ MaxGroup-1:0] pop_row_odd;
  count_t                 pop_even;
  count_t                 pop_odd;
  logic   [ MaxGroup-1:0] push_even;
  logic   [ MaxGroup-1:0] push_odd;
  row_t   [ MaxGroup-1:0] push_row;
  count_t                 commit_pop_even;
  count_t                 commit_pop_odd;
  logic                   restore_ckpt;
  logic                   restore_retire;
  logic   [ListDepth-1:0] free_rows_even;
  logic   [ListDepth-1:0] free_rows_odd;

  ncv_rename_freelist #(
      .Depth    (ListDepth),
      .InitCount(InitFree),
      .InitFirst(NumArch / 2),
      .MaxPop   (MaxGroup),
      .MaxPush  (MaxGroup)
  ) u_free_even (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .count_o           (free_even),
      .head_o            (head_even),
      .pop_row_o         (pop_row_even),
      .pop_count_i       (pop_even),
      .push_valid_i      (push_even),
      .push_row_i        (push_row),
      .commit_pop_count_i(commit_pop_even),
      .restore_ckpt_i    (restore_ckpt),
      .restore_head_i    (ckpt_head_even_q[kill_index]),
      .restore_commit_i  (restore_retire),
      .free_rows_o       (free_rows_even)
  );

  ncv_rename_freelist #(
      .Depth    (ListDepth),
      .InitCount(InitFree),
      .InitFirst(NumArch / 2),
      .MaxPop   (MaxGroup),
      .MaxPush  (MaxGroup)
  ) u_free_odd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .count_o           (free_odd),
      .head_o            (head_odd),
      .pop_row_o         (pop_row_odd),
      .pop_count_i       (pop_odd),
      .push_valid_i      (push_odd),
      .push_row_i        (push_row),
      .commit_pop_count_i(commit_pop_odd),
      .restore_ckpt_i    (restore_ckpt),
      .restore_head_i    (ckpt_head_odd_q[kill_index]),
      .restore_commit_i  (restore_retire),
      .free_rows_o       (free_rows_odd)
  );

  // --------------------------------------------------------------------------
  // Rename stage
  // --------------------------------------------------------------------------

  logic                      uop_allocates;
  logic                      uop_writes;
  count_t                    alloc_count;
  count_t                    take_even;
  count_t                    take_odd;
  logic                      regs_available;
  queue_e                    queue_sel;
  logic                      stall;
  logic                      fire;
  preg_t      [MaxGroup-1:0] new_preg;
  preg_t      [MaxGroup-1:0] old_preg;
  preg_t      [MaxGroup-1:0] vs1_preg;
  preg_t      [MaxGroup-1:0] vs2_preg;
  ckpt_mask_t                open_mask;
  ckpt_mask_t                resolve_mask;

  assign uop_allocates = !uop_i.illegal && !uop_i.no_exec;
  assign uop_writes    = uop_allocates && uop_i.vd_write;
  assign alloc_count   = uop_writes ? count_t'(uop_vd_nregs(uop_i)) : '0;
  assign queue_sel     = fu_queue(uop_i.fu);

  // Allocation plans
  // Each group size gets its split, registers and allocation vector from the
  // free-list state alone, and the micro-op only selects its plan. This keeps
  // the micro-op decode off the port-to-port path to the issue scoreboard.
  typedef logic [NumPhysRegs-1:0] alloc_vec_t;

  alloc_vec_t [MaxGroup:0]               even_prefix;
  alloc_vec_t [MaxGroup:0]               odd_prefix;
  count_t     [MaxGroup:0]               plan_even;
  count_t     [MaxGroup:0]               plan_odd;
  logic       [MaxGroup:0]               plan_available;
  preg_t      [MaxGroup:0][MaxGroup-1:0] plan_preg;
  alloc_vec_t [MaxGroup:0]               plan_alloc;

  always_comb begin
    alloc_vec_t even_run;
    alloc_vec_t odd_run;
    even_run = '0;
    odd_run  = '0;
    for (int rank = 0; rank <= MaxGroup; rank++) begin
      even_prefix[rank] = even_run;
      odd_prefix[rank]  = odd_run;
      if (rank < MaxGroup) begin
        even_run = even_run | (alloc_vec_t'(1) << {pop_row_even[rank], 1'b0});
        odd_run  = odd_run | (alloc_vec_t'(1) << {pop_row_odd[rank], 1'b1});
      end
    end
  end

  // Split between the lists. A group alternates parity from even, a single
  // register takes the fuller list, and a short list gives way to the other.
  // Segment groups of three, five or seven registers take the extra one
  // from the even list. Slots below twice the pair count alternate, the rest
  // take the longer run.
  always_comb begin
    for (int size = 0; size <= MaxGroup; size++) begin
      count_t group_count;
      count_t half_count;
      count_t even_take;
      count_t odd_take;
      count_t pair_count;

      group_count = count_t'(size);
      half_count  = group_count >> 1;
      even_take   = group_count - half_count;
      odd_take    = half_count;

      if (group_count == count_t'(1)) begin
        even_take = count_t'(free_even >= free_odd);
        odd_take  = count_t'(free_even < free_odd);
      end else if (free_even < ptr_t'(even_take)) begin
        even_take = count_t'(free_even);
        odd_take  = group_count - count_t'(free_even);
      end else if (free_odd < ptr_t'(half_count)) begin
        odd_take  = count_t'(free_odd);
        even_take = group_count - count_t'(free_odd);
      end

      pair_count           = (even_take < odd_take) ? even_take : odd_take;
      plan_even[size]      = even_take;
      plan_odd[size]       = odd_take;
      plan_available[size] = (free_even + free_odd) >= ptr_t'(group_count);
      plan_alloc[size]     = even_prefix[even_take] | odd_prefix[odd_take];

      for (int slot = 0; slot < MaxGroup; slot++) begin
        logic              odd_slot;
        logic [CountW-2:0] rank;
        if (count_t'(slot) < (pair_count << 1)) begin
          odd_slot = slot[0];
          rank     = (CountW - 1)'(slot >> 1);
        end else begin
          odd_slot = odd_take > even_take;
          rank     = (CountW - 1)'(count_t'(slot) - pair_count);
        end
        plan_preg[size][slot] = odd_slot ? preg_t'({pop_row_odd[rank], 1'b1})
                                         : preg_t'({pop_row_even[rank], 1'b0});
      end
    end
  end

  assign take_even      = plan_even[alloc_count];
  assign take_odd       = plan_odd[alloc_count];
  assign new_preg       = plan_preg[alloc_count];
  assign regs_available = plan_available[alloc_count];

  // Source and old destination mappings
  always_comb begin
    for (int slot = 0; slot < MaxGroup; slot++) begin
      vs1_preg[slot] = map_q[arch_t'(uop_i.vs1.base)+arch_t'(slot)];
      vs2_preg[slot] = map_q[arch_t'(uop_i.vs2.base)+arch_t'(slot)];
      old_preg[slot] = map_q[arch_t'(uop_i.vd.base)+arch_t'(slot)];
    end
  end

  // Nothing is renamed while a kill or trap restores the map, or in the
  // cycle after a kill, because the ROB flush of that cycle would hit the
  // reused tail id.
  assign stall = kill_valid_i || kill_seen_q || (commit_i.valid && commit_i.flush);

  assign uop_ready_o = !stall && rob_alloc_ready_i && regs_available &&
                       (!uop_allocates || queue_ready_i[queue_sel]);
  assign fire = uop_valid_i && uop_ready_o;

  assign pop_even = fire ? take_even : '0;
  assign pop_odd = fire ? take_odd : '0;

  // A tag resolved in this cycle opens nothing
  assign resolve_mask = resolve_valid_i ? ckpt_mask_t'(1) << resolve_tag_i : '0;
  assign open_mask = fire ? ckpt_mask_t'(uop_i.tags) & ~resolve_mask : '0;

  // --------------------------------------------------------------------------
  // Outputs to ROB and issue
  // --------------------------------------------------------------------------

  always_comb begin
    rob_alloc_o              = '0;
    rob_alloc_o.complete     = !uop_allocates;
    rob_alloc_o.exc          = uop_i.illegal;
    rob_alloc_o.cause        = uop_i.illegal ? CauseIllegalInsn : CauseNone;
    rob_alloc_o.scalar_valid = !uop_i.illegal && uop_i.no_exec && uop_i.scalar_dest;
    rob_alloc_o.scalar       = uop_i.scalar;
    rob_alloc_o.vd_write     = uop_writes;
    rob_alloc_o.is_load      = uop_allocates && uop_i.fu == FuLoad;
    rob_alloc_o.is_store     = uop_allocates && uop_i.fu == FuStore;
    rob_alloc_o.vd_base      = uop_i.vd.base;
    rob_alloc_o.vd_nregs     = 4'(alloc_count);
    rob_alloc_o.vd_new       = new_preg;
    rob_alloc_o.vd_old       = old_preg;
    rob_alloc_o.tags         = uop_i.tags;
  end

  always_comb begin
    issue_uop_o             = '0;
    issue_uop_o.uop         = uop_i;
    issue_uop_o.rob_id      = rob_tail_id_i;
    issue_uop_o.vs1_preg    = vs1_preg;
    issue_uop_o.vs2_preg    = vs2_preg;
    issue_uop_o.vd_preg     = new_preg;
    issue_uop_o.vd_old_preg = old_preg;
    issue_uop_o.v0_preg     = map_q[0];
  end

  assign rob_alloc_valid_o = fire;
  assign issue_valid_o     = fire && uop_allocates;

  assign preg_alloc_o      = fire ? plan_alloc[alloc_count] : '0;

  // --------------------------------------------------------------------------
  // Commit
  // --------------------------------------------------------------------------

  // Stores release nothing, so the store flag is not needed here
  logic unused_commit_store;

  assign unused_commit_store = commit_i.is_store;

  always_comb begin
    retire_map_d    = retire_map_q;
    push_even       = '0;
    push_odd        = '0;
    commit_pop_even = '0;
    commit_pop_odd  = '0;

    for (int slot = 0; slot < MaxGroup; slot++) begin
      push_row[slot] = row_t'(commit_i.vd_old[slot] >> 1);
      if (commit_i.valid && 4'(slot) < commit_i.vd_nregs) begin
        retire_map_d[arch_t'(commit_i.vd_base)+arch_t'(slot)] = commit_i.vd_new[slot];
        push_even[slot] = !commit_i.vd_old[slot][0];
        push_odd[slot] = commit_i.vd_old[slot][0];
        if (commit_i.vd_new[slot][0]) begin
          commit_pop_odd = commit_pop_odd + count_t'(1);
        end else begin
          commit_pop_even = commit_pop_even + count_t'(1);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Kill, resolve and restore
  // --------------------------------------------------------------------------

  ckpt_mask_t kill_free_mask;
  logic       kill_tag_open;

  // A kill-all restores one cycle late so that a commit the host made in
  // the kill cycle, which arrives here a cycle later, is in the retirement
  // map first. Rename is stalled in both cycles.
  assign restore_retire = (commit_i.valid && commit_i.flush) || kill_all_seen_q;
  assign kill_tag_open  = kill_valid_i && !kill_all_i && ckpt_valid_q[kill_index];
  assign restore_ckpt   = kill_tag_open && !restore_retire;

  always_comb begin
    for (int ckpt = 0; ckpt < NumCkpt; ckpt++) begin
      kill_free_mask[ckpt] = ckpt_valid_q[ckpt] &&
          (ckpt_rob_id_q[ckpt] == ckpt_rob_id_q[kill_index] ||
           rob_older(ckpt_rob_id_q[kill_index], ckpt_rob_id_q[ckpt]));
    end
  end

  always_comb begin
    ckpt_valid_d = ckpt_valid_q & ~resolve_mask;

    if (restore_retire || (kill_valid_i && kill_all_i)) begin
      ckpt_valid_d = '0;
    end else if (kill_tag_open) begin
      ckpt_valid_d = ckpt_valid_d & ~kill_free_mask;
    end

    ckpt_valid_d = ckpt_valid_d | open_mask;
  end

  // --------------------------------------------------------------------------
  // Map update
  // --------------------------------------------------------------------------

  always_comb begin
    map_d = map_q;

    if (restore_retire) begin
      map_d = retire_map_d;
    end else if (restore_ckpt) begin
      map_d = ckpt_map_q[kill_index];
    end else if (fire) begin
      for (int slot = 0; slot < MaxGroup; slot++) begin
        if (count_t'(slot) < alloc_count) begin
          map_d[arch_t'(uop_i.vd.base)+arch_t'(slot)] = new_preg[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int areg = 0; areg < NumArch; areg++) begin
        map_q[areg]        <= preg_t'(areg);
        retire_map_q[areg] <= preg_t'(areg);
      end
      ckpt_valid_q    <= '0;
      kill_seen_q     <= 1'b0;
      kill_all_seen_q <= 1'b0;
    end else begin
      map_q           <= map_d;
      retire_map_q    <= retire_map_d;
      ckpt_valid_q    <= ckpt_valid_d;
      kill_seen_q     <= kill_valid_i && (kill_all_i || kill_tag_open);
      kill_all_seen_q <= kill_valid_i && kill_all_i;
    end
  end

  // --------------------------------------------------------------------------
  // Checkpoint storage
  // --------------------------------------------------------------------------

  // Snapshot data is qualified by ckpt_valid_q and needs no reset
  always_ff @(posedge clk_i) begin
    for (int ckpt = 0; ckpt < NumCkpt; ckpt++) begin
      if (open_mask[ckpt]) begin
        ckpt_map_q[ckpt]       <= map_q;
        ckpt_head_even_q[ckpt] <= head_even;
        ckpt_head_odd_q[ckpt]  <= head_odd;
        ckpt_rob_id_q[ckpt]    <= rob_tail_id_i;
      end
    end
  end

  always_comb begin
    ckpt_valid_o  = '0;
    ckpt_rob_id_o = '0;
    for (int ckpt = 0; ckpt < NumCkpt; ckpt++) begin
      ckpt_valid_o[ckpt]  = ckpt_valid_q[ckpt];
      ckpt_rob_id_o[ckpt] = ckpt_rob_id_q[ckpt];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  if (NumArch > NumArchRegs || NumPhys > NumPhysRegs || NumCkpt > NumCheckpoints ||
      NumCkpt < 2 || NumPhys <= NumArch || (1 << ArchW) != NumArch || (1 << RowW) != ListDepth) begin : g_cfg_check
    $error("ncv_rename: unsupported configuration");
  end

  // Registers awaiting release, tracked from allocation and commit. Each
  // checkpoint keeps its own copy so that a kill restores it exactly.
  typedef logic [NumPhys-1:0] preg_vec_t;

  preg_vec_t               pending_q;
  preg_vec_t               pending_d;
  preg_vec_t [NumCkpt-1:0] ckpt_pending_q;
  preg_vec_t               released;
  preg_vec_t               replaced;
  preg_vec_t               mapped;
  preg_vec_t               free;
  logic                    map_distinct;
  logic                    release_ok;
  logic                    partition_ok;

  always_comb begin
    released = '0;
    replaced = '0;
    for (int slot = 0; slot < MaxGroup; slot++) begin
      if (commit_i.valid && 4'(slot) < commit_i.vd_nregs) begin
        released[commit_i.vd_old[slot]] = 1'b1;
      end
      if (fire && count_t'(slot) < alloc_count) begin
        replaced[old_preg[slot]] = 1'b1;
      end
    end
  end

  always_comb begin
    pending_d = pending_q & ~released;
    if (restore_retire) begin
      pending_d = '0;
    end else if (restore_ckpt) begin
      pending_d = ckpt_pending_q[kill_index] & ~released;
    end else begin
      pending_d = pending_d | replaced;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= '0;
      ckpt_pending_q <= '0;
    end else begin
      pending_q <= pending_d;
      for (int ckpt = 0; ckpt < NumCkpt; ckpt++) begin
        if (open_mask[ckpt]) begin
          ckpt_pending_q[ckpt] <= pending_q & ~released;
        end else begin
          ckpt_pending_q[ckpt] <= ckpt_pending_q[ckpt] & ~released;
        end
      end
    end
  end

  always_comb begin
    mapped       = '0;
    free         = '0;
    map_distinct = 1'b1;
    for (int areg = 0; areg < NumArch; areg++) begin
      mapped[map_q[areg]] = 1'b1;
      for (int other = areg + 1; other < NumArch; other++) begin
        if (map_q[areg] == map_q[other]) begin
          map_distinct = 1'b0;
        end
      end
    end
    for (int row = 0; row < ListDepth; row++) begin
      free[2*row]   = free_rows_even[row];
      free[2*row+1] = free_rows_odd[row];
    end
  end

  // Every register is free, mapped or awaiting release, and in one set only.
  // The free lists check their own entries for repeats.
  assign partition_ok = map_distinct &&
                        ((free & mapped) == '0) &&
                        ((free & pending_q) == '0) &&
                        ((mapped & pending_q) == '0) &&
                        ((free | mapped | pending_q) == '1);

  // A commit releases only registers that await release
  assign release_ok = (released & ~pending_q) == '0;

  logic rename_hold;
  logic ckpt_reuse;
  logic commit_in_ckpt;
  logic resolve_killed;

  assign rename_hold    = kill_valid_i || kill_seen_q || restore_retire;
  assign ckpt_reuse     = fire && ((ckpt_mask_t'(uop_i.tags) & ~resolve_mask & ckpt_valid_q) != '0);
  assign resolve_killed = kill_valid_i && !kill_all_i && resolve_mask[kill_index];

  always_comb begin
    commit_in_ckpt = 1'b0;
    for (int ckpt = 0; ckpt < NumCkpt; ckpt++) begin
      if (commit_i.valid && ckpt_valid_q[ckpt] && commit_i.rob_id == ckpt_rob_id_q[ckpt]) begin
        commit_in_ckpt = 1'b1;
      end
    end
  end

  // Yosys reads these one-expression forms for the proofs
`ifdef FORMAL
  // Host rule the proofs take as given
  assume property (@(posedge clk_i) !rst_ni || !ckpt_reuse);

  assert property (@(posedge clk_i) !rst_ni || partition_ok);
  assert property (@(posedge clk_i) !rst_ni || release_ok);
  assert property (@(posedge clk_i) !rst_ni || !(fire && rename_hold));
  assert property (@(posedge clk_i) !rst_ni || !commit_in_ckpt);
`else
  // Register ownership
  assert property (@(posedge clk_i) disable iff (!rst_ni) partition_ok)
  else $error("ncv_rename: register ownership broken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_ok)
  else $error("ncv_rename: release of a register not awaiting release");

  // Nothing renamed during a restore
  assert property (@(posedge clk_i) disable iff (!rst_ni) rename_hold |-> !fire);

  // Handshakes with ROB and issue queue
  assert property (@(posedge clk_i) disable iff (!rst_ni) rob_alloc_valid_o |-> rob_alloc_ready_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_o |-> queue_ready_i[fu_queue(
      issue_uop_o.uop.fu
  )]);

  // Host rules: a tag is reused only after it is freed, nothing under an
  // open checkpoint is committed, and no tag is resolved and killed at once
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ckpt_reuse);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_in_ckpt);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !resolve_killed)
  else $error("ncv_rename: resolve and kill of one tag in one cycle");
`endif
`endif

endmodule

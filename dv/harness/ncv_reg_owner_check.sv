// ============================================================================
// ncv_reg_owner_check.sv
// Physical register ownership across rename and ROB
// ============================================================================

module ncv_reg_owner_check
  import ncv_pkg::*;
#(
    parameter  ncv_cfg_t    Cfg       = NcvCfg,
    localparam int unsigned NumArch   = Cfg.arch_regs,
    localparam int unsigned NumPhys   = Cfg.phys_regs,
    localparam int unsigned NumCkpt   = Cfg.checkpoints,
    localparam int unsigned Entries   = Cfg.rob_entries,
    localparam int unsigned ListDepth = NumPhys / 2,
    localparam int unsigned RowW      = $clog2(ListDepth),
    localparam int unsigned PtrW      = RowW + 1,
    localparam int unsigned MappingW  = 1 + AregW + 4 + 2 * MaxGroup * PregW
) (
    input logic clk_i,
    input logic rst_ni,

    // Rename maps and checkpoints
    input preg_t    [              NumArch-1:0] map_i,
    input preg_t    [              NumArch-1:0] retire_map_i,
    input preg_t    [NumCkpt-1:0][NumArch-1:0] ckpt_map_i,
    input logic     [NumCkpt-1:0][   PtrW-1:0] ckpt_head_even_i,
    input logic     [NumCkpt-1:0][   PtrW-1:0] ckpt_head_odd_i,
    input tag_set_t                             ckpt_valid_i,
    input rob_id_t  [       NumCheckpoints-1:0] ckpt_rob_id_i,

    // Free lists
    input logic [ListDepth-1:0][RowW-1:0] even_rows_i,
    input logic [     PtrW-1:0]           even_head_i,
    input logic [     PtrW-1:0]           even_commit_head_i,
    input logic [     PtrW-1:0]           even_tail_i,
    input logic [ListDepth-1:0][RowW-1:0] odd_rows_i,
    input logic [     PtrW-1:0]           odd_head_i,
    input logic [     PtrW-1:0]           odd_commit_head_i,
    input logic [     PtrW-1:0]           odd_tail_i,

    // ROB window, destinations and broadcasts
    input rob_id_t                             rob_head_i,
    input rob_id_t                             rob_tail_i,
    input logic    [Entries-1:0][MappingW-1:0] rob_mapping_i,
    input commit_t                             commit_i,
    input flush_t                              flush_i
);

  typedef logic [RowW-1:0] row_t;
  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [$clog2(Entries)-1:0] index_t;
  typedef int unsigned owner_count_t[NumPhys];

  // Same layout as the ROB's own mapping entry
  typedef struct packed {
    logic                 is_store;
    areg_t                vd_base;
    logic [3:0]           vd_nregs;
    preg_t [MaxGroup-1:0] vd_new;
    preg_t [MaxGroup-1:0] vd_old;
  } mapping_t;

  mapping_t [Entries-1:0] rob_mapping;

  assign rob_mapping = rob_mapping_i;

  // --------------------------------------------------------------------------
  // Release queue
  // --------------------------------------------------------------------------

  // Rename lets go of an old register when the commit reaches it, one
  // cycle after the ROB head has moved, so the commit on its way is the
  // oldest entry of the queue.
  rob_id_t queue_head;
  rob_id_t queue_count;

  assign queue_head  = rob_head_i - rob_id_t'(commit_i.valid);
  assign queue_count = rob_tail_i - queue_head;

  function automatic logic [3:0] queue_nregs(int position);
    index_t index;
    index = index_t'(queue_head + rob_id_t'(position));
    if (position == 0 && commit_i.valid) begin
      return commit_i.vd_nregs;
    end
    return rob_mapping[index].vd_nregs;
  endfunction

  function automatic preg_t queue_old(int position, int slot);
    index_t index;
    index = index_t'(queue_head + rob_id_t'(position));
    if (position == 0 && commit_i.valid) begin
      return commit_i.vd_old[slot];
    end
    return rob_mapping[index].vd_old[slot];
  endfunction

  // --------------------------------------------------------------------------
  // Owner counts
  // --------------------------------------------------------------------------

  function automatic void count_rows(inout owner_count_t owners,
                                     input logic [ListDepth-1:0][RowW-1:0] rows,
                                     input ptr_t first, input ptr_t last, input logic parity);
    for (int index = 0; index < ListDepth; index++) begin
      if ({1'b0, row_t'(index) - first[RowW-1:0]} < ptr_t'(last - first)) begin
        owners[{rows[index], parity}]++;
      end
    end
  endfunction

  function automatic void count_map(inout owner_count_t owners,
                                    input preg_t [NumArch-1:0] map);
    for (int areg = 0; areg < NumArch; areg++) begin
      owners[map[areg]]++;
    end
  endfunction

  function automatic void count_queue(inout owner_count_t owners, input int positions);
    for (int position = 0; position < positions; position++) begin
      for (int slot = 0; slot < MaxGroup; slot++) begin
        if (4'(slot) < queue_nregs(position)) begin
          owners[queue_old(position, slot)]++;
        end
      end
    end
  endfunction

  // First register not held exactly once, or -1
  function automatic int first_fault(owner_count_t owners);
    for (int preg = 0; preg < NumPhys; preg++) begin
      if (owners[preg] != 1) begin
        return preg;
      end
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Partitions
  // --------------------------------------------------------------------------

  // The speculative and checkpoint partitions are skipped in the cycle after
  // a trap commit or kill-all. The ROB has emptied at that edge, and rename
  // restores from its retirement map only in this cycle.
  logic                   restoring;
  int                     retire_fault;
  int                     spec_fault;
  int                     ckpt_fault    [NumCkpt];
  logic   [NumCkpt-1:0]   ckpt_in_queue;

  assign restoring = flush_i.valid && flush_i.all;

  always_comb begin
    owner_count_t owners;

    // Retirement map and the lists from their commit heads
    owners = '{default: 0};
    count_map(owners, retire_map_i);
    count_rows(owners, even_rows_i, even_commit_head_i, even_tail_i, 1'b0);
    count_rows(owners, odd_rows_i, odd_commit_head_i, odd_tail_i, 1'b1);
    retire_fault = first_fault(owners);

    // Speculative map, free rows and every old register in the queue
    owners = '{default: 0};
    count_map(owners, map_i);
    count_rows(owners, even_rows_i, even_head_i, even_tail_i, 1'b0);
    count_rows(owners, odd_rows_i, odd_head_i, odd_tail_i, 1'b1);
    count_queue(owners, int'(queue_count));
    spec_fault = restoring ? -1 : first_fault(owners);

    // Each open checkpoint with the old registers of the entries before
    // its opener
    for (int ckpt = 0; ckpt < NumCkpt; ckpt++) begin
      rob_id_t position;
      position            = ckpt_rob_id_i[ckpt] - queue_head;
      ckpt_in_queue[ckpt] = restoring || !ckpt_valid_i[ckpt] || position < queue_count;
      ckpt_fault[ckpt]    = -1;
      if (ckpt_valid_i[ckpt] && !restoring && ckpt_in_queue[ckpt]) begin
        owners = '{default: 0};
        count_map(owners, ckpt_map_i[ckpt]);
        count_rows(owners, even_rows_i, ckpt_head_even_i[ckpt], even_tail_i, 1'b0);
        count_rows(owners, odd_rows_i, ckpt_head_odd_i[ckpt], odd_tail_i, 1'b1);
        count_queue(owners, int'(position));
        ckpt_fault[ckpt] = first_fault(owners);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  a_retire_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_fault < 0)
  else $error("ncv_reg_owner_check: p%0d not held once by retirement map and free lists",
              retire_fault);

  a_spec_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spec_fault < 0)
  else $error("ncv_reg_owner_check: p%0d not held once by map, free lists and release queue",
              spec_fault);

  a_queue_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count <= rob_id_t'(Entries));

  for (genvar ckpt = 0; ckpt < NumCkpt; ckpt++) begin : g_ckpt
    a_ckpt_in_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ckpt_in_queue[ckpt])
    else $error("ncv_reg_owner_check: checkpoint %0d opener outside the ROB window", ckpt);

    a_ckpt_owned :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ckpt_fault[ckpt] < 0)
    else $error("ncv_reg_owner_check: p%0d not held once under checkpoint %0d",
                ckpt_fault[ckpt], ckpt);
  end

endmodule

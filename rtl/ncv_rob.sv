// ============================================================================
// ncv_rob.sv
// Reorder buffer, completion reporting, commit and flush
// ============================================================================

module ncv_rob
  import ncv_pkg::*;
#(
    parameter ncv_cfg_t Cfg    = NcvCfg,
    parameter type      cmpl_t = ncv_cmpl_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation from rename
    input  logic       alloc_valid_i,
    output logic       alloc_ready_o,
    input  rob_alloc_t alloc_i,
    output rob_id_t    tail_id_o,

    // Status from the execution units
    input logic    [NumStatusPorts-1:0] status_valid_i,
    input status_t [NumStatusPorts-1:0] status_i,
    input vrf_wb_t [      NumBanks-1:0] vrf_wb_i,

    // Host completion, commit and kill
    output logic  cmpl_valid_o,
    input  logic  cmpl_ready_i,
    output cmpl_t cmpl_o,
    input  logic  commit_i,
    input  logic  kill_valid_i,
    input  logic  kill_all_i,
    input  tag_t  kill_tag_i,
    input  logic  resolve_valid_i,
    input  tag_t  resolve_tag_i,

    // Checkpoint state from rename
    input tag_set_t                      ckpt_valid_i,
    input rob_id_t  [NumCheckpoints-1:0] ckpt_rob_id_i,

    // Broadcasts
    output commit_t commit_o,
    output flush_t  flush_o
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  // Ids count modulo 2 * RobEntries whatever the depth, so rob_older holds
  // for a reduced instance too. The entry index is the low part of the id.
  localparam int unsigned Entries = Cfg.rob_entries;
  localparam int unsigned IndexW = $clog2(Entries);

  typedef logic [IndexW-1:0] index_t;

  // Result fields, written at allocation and again by the status event
  typedef struct packed {
    logic       exc;
    exc_cause_e cause;
    elem_idx_t  exc_elem;
    logic       vl_trim;
    vl_t        trim_vl;
    fflags_t    fflags;
    logic       vxsat;
    logic       scalar_valid;
    xlen_t      scalar;
  } result_t;

  // Destination mapping, broadcast at commit
  typedef struct packed {
    logic                 is_store;
    areg_t                vd_base;
    logic [3:0]           vd_nregs;
    preg_t [MaxGroup-1:0] vd_new;
    preg_t [MaxGroup-1:0] vd_old;
  } mapping_t;

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------

  result_t  [Entries-1:0] result_q;
  result_t  [Entries-1:0] result_d;
  mapping_t [Entries-1:0] mapping_q;
  logic     [Entries-1:0] complete_q;
  logic     [Entries-1:0] complete_d;
  logic     [Entries-1:0] status_seen_q;
  logic     [Entries-1:0] status_seen_d;
  logic     [Entries-1:0] wb_seen_q;
  logic     [Entries-1:0] wb_seen_d;
  logic     [Entries-1:0] vd_write_q;
  rob_id_t                head_q;
  rob_id_t                head_d;
  rob_id_t                report_q;
  rob_id_t                report_d;
  rob_id_t                tail_q;
  rob_id_t                tail_d;
  rob_id_t                count;
  rob_id_t                reported;

  // Entries with an exception, a hardware error or a trimmed vl stop
  // reporting and flush at commit
  logic     [Entries-1:0] entry_done;
  logic     [Entries-1:0] entry_stops;

  always_comb begin
    for (int index = 0; index < Entries; index++) begin
      entry_done[index]  = complete_q[index] ||
                           (status_seen_q[index] && (!vd_write_q[index] || wb_seen_q[index]));
      entry_stops[index] = result_q[index].exc || result_q[index].vl_trim;
    end
  end

  assign count         = tail_q - head_q;
  assign reported      = report_q - head_q;
  assign tail_id_o     = tail_q;

  assign alloc_ready_o = count < rob_id_t'(Entries);

  function automatic logic id_live(rob_id_t id, rob_id_t head, rob_id_t tail);
    return rob_id_t'(id - head) < rob_id_t'(tail - head);
  endfunction

  // --------------------------------------------------------------------------
  // Kill decode
  // --------------------------------------------------------------------------

  mapping_t head_mapping;
  logic    commit_fire;
  logic    commit_flush;
  logic    discard_all;
  logic    discard_tail;
  rob_id_t kill_id;
  logic    kill_id_live;
  rob_id_t head_next;

  assign head_mapping = mapping_q[index_t'(head_q)];
  assign commit_fire = commit_i;
  assign commit_flush = commit_fire && entry_stops[index_t'(head_q)];
  assign head_next = commit_fire ? head_q + rob_id_t'(1) : head_q;
  assign kill_id = ckpt_rob_id_i[kill_tag_i];

  // A kill by tag acts only while its opener is still in the window. Right
  // after a trap commit the checkpoint is still shown valid for one cycle,
  // but its opener was discarded with the trap.
  assign discard_all = commit_flush || (kill_valid_i && kill_all_i);
  assign kill_id_live = id_live(kill_id, head_next, tail_q);
  assign discard_tail = !discard_all && kill_valid_i && !kill_all_i && ckpt_valid_i[kill_tag_i] &&
                        kill_id_live;

  always_comb begin
    head_d   = head_next;
    tail_d   = tail_q;
    report_d = report_q;

    if (cmpl_valid_o && cmpl_ready_i) begin
      report_d = report_q + rob_id_t'(1);
    end

    if (discard_all) begin
      tail_d   = head_next;
      report_d = head_next;
    end else if (discard_tail) begin
      tail_d = kill_id;
      if (rob_older(kill_id, report_d)) begin
        report_d = kill_id;
      end
    end else if (alloc_valid_i) begin
      tail_d = tail_q + rob_id_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      report_q <= '0;
      tail_q   <= '0;
    end else begin
      head_q   <= head_d;
      report_q <= report_d;
      tail_q   <= tail_d;
    end
  end

  // --------------------------------------------------------------------------
  // Entry updates
  // --------------------------------------------------------------------------

  // Events for ids outside the window belong to instructions discarded at
  // the last edge and are dropped
  logic [NumStatusPorts-1:0] status_live;
  logic [      NumBanks-1:0] wb_live;

  always_comb begin
    for (int port = 0; port < NumStatusPorts; port++) begin
      status_live[port] = status_valid_i[port] && id_live(status_i[port].rob_id, head_q, tail_q);
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      wb_live[bank] = vrf_wb_i[bank].valid && vrf_wb_i[bank].last &&
          id_live(vrf_wb_i[bank].rob_id, head_q, tail_q);
    end
  end

  // Loads and checkpoint tags need no tracking here
  logic unused_alloc;

  assign unused_alloc = ^{alloc_i.is_load, alloc_i.tags};

  always_comb begin
    result_d      = result_q;
    complete_d    = complete_q;
    status_seen_d = status_seen_q;
    wb_seen_d     = wb_seen_q;

    for (int index = 0; index < Entries; index++) begin
      for (int port = 0; port < NumStatusPorts; port++) begin
        if (status_live[port] && index_t'(status_i[port].rob_id) == index_t'(index)) begin
          status_seen_d[index]         = 1'b1;
          result_d[index].exc          = status_i[port].exc;
          result_d[index].cause        = status_i[port].cause;
          result_d[index].exc_elem     = status_i[port].exc_elem;
          result_d[index].vl_trim      = status_i[port].vl_trim;
          result_d[index].trim_vl      = status_i[port].trim_vl;
          result_d[index].fflags       = status_i[port].fflags;
          result_d[index].vxsat        = status_i[port].vxsat;
          result_d[index].scalar_valid = status_i[port].scalar_valid;
          result_d[index].scalar       = status_i[port].scalar;
        end
      end

      for (int bank = 0; bank < NumBanks; bank++) begin
        if (wb_live[bank] && index_t'(vrf_wb_i[bank].rob_id) == index_t'(index)) begin
          wb_seen_d[index] = 1'b1;
        end
      end
    end

    // The tail entry is outside the window, so no event above touched it
    if (alloc_valid_i) begin
      complete_d[index_t'(tail_q)]            = alloc_i.complete;
      status_seen_d[index_t'(tail_q)]         = 1'b0;
      wb_seen_d[index_t'(tail_q)]             = 1'b0;

      result_d[index_t'(tail_q)]              = '0;
      result_d[index_t'(tail_q)].exc          = alloc_i.exc;
      result_d[index_t'(tail_q)].cause        = alloc_i.cause;
      result_d[index_t'(tail_q)].scalar_valid = alloc_i.scalar_valid;
      result_d[index_t'(tail_q)].scalar       = alloc_i.scalar;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q    <= '0;
      status_seen_q <= '0;
      wb_seen_q     <= '0;
      vd_write_q    <= '0;
    end else begin
      complete_q    <= complete_d;
      status_seen_q <= status_seen_d;
      wb_seen_q     <= wb_seen_d;
      if (alloc_valid_i) begin
        vd_write_q[index_t'(tail_q)] <= alloc_i.vd_write;
      end
    end
  end

  // Payloads are qualified by the window pointers and need no reset
  always_ff @(posedge clk_i) begin
    result_q <= result_d;
    if (alloc_valid_i) begin
      mapping_q[index_t'(tail_q)] <= '{
          is_store: alloc_i.is_store,
          vd_base: alloc_i.vd_base,
          vd_nregs: alloc_i.vd_write ? alloc_i.vd_nregs : '0,
          vd_new: alloc_i.vd_new,
          vd_old: alloc_i.vd_old
      };
    end
  end

  // --------------------------------------------------------------------------
  // Completion reporting
  // --------------------------------------------------------------------------

  result_t report_result;
  index_t  last_reported;
  logic    report_blocked;
  logic    report_in_kill;
  logic    report_killed;
  logic    hw_error;

  assign report_result = result_q[index_t'(report_q)];
  assign last_reported = index_t'(report_q) - index_t'(1);
  assign report_blocked = (report_q != head_q) && entry_stops[last_reported];

  // An entry that the host discards in this cycle is not offered
  assign report_in_kill = kill_valid_i && ckpt_valid_i[kill_tag_i] && !rob_older(report_q, kill_id);
  assign report_killed = (kill_valid_i && kill_all_i) || report_in_kill;

  assign cmpl_valid_o = (report_q != tail_q) && entry_done[index_t'(report_q)] &&
                        !report_blocked && !report_killed;

  assign hw_error = report_result.exc && report_result.cause == CauseHwError;

  always_comb begin
    cmpl_o              = '0;
    cmpl_o.rob_idx      = rob_idx_t'(report_q);
    cmpl_o.exc          = report_result.exc;
    cmpl_o.cause        = report_result.exc ? report_result.cause : CauseNone;
    cmpl_o.vstart       = report_result.exc ? report_result.exc_elem : '0;
    cmpl_o.vl_trim      = report_result.vl_trim;
    cmpl_o.vl           = report_result.vl_trim ? report_result.trim_vl : '0;
    cmpl_o.fflags       = report_result.fflags;
    cmpl_o.vxsat        = report_result.vxsat;
    cmpl_o.hw_err       = hw_error;
    cmpl_o.scalar_valid = report_result.scalar_valid;
    cmpl_o.scalar       = report_result.scalar;
  end

  // --------------------------------------------------------------------------
  // Commit and flush broadcasts
  // --------------------------------------------------------------------------

  commit_t commit_d;
  flush_t  flush_d;

  always_comb begin
    commit_d          = '0;
    commit_d.valid    = commit_fire;
    commit_d.rob_id   = head_q;
    commit_d.is_store = head_mapping.is_store;
    commit_d.flush    = commit_flush;
    commit_d.vd_base  = head_mapping.vd_base;
    commit_d.vd_nregs = head_mapping.vd_nregs;
    commit_d.vd_new   = head_mapping.vd_new;
    commit_d.vd_old   = head_mapping.vd_old;

    flush_d           = '0;
    flush_d.valid     = discard_all || discard_tail;
    flush_d.all       = discard_all;
    flush_d.rob_id    = discard_all ? head_next : kill_id;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_o <= '0;
      flush_o  <= '0;
    end else begin
      commit_o <= commit_d;
      flush_o  <= flush_d;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  if (Entries > RobEntries || Entries < 2 || (1 << IndexW) != Entries) begin : g_cfg_check
    $error("ncv_rob: unsupported configuration");
  end

  // Events outside the window are accepted only in the flush cycle, for
  // instructions discarded at the edge before it
  logic                      event_stray;
  logic                      status_twice;
  logic                      wb_unexpected;
  logic                      commit_unreported;
  logic                      commit_not_done;
  logic                      window_ok;
  logic [NumStatusPorts-1:0] status_flushed;
  logic [      NumBanks-1:0] wb_in_window;
  logic [      NumBanks-1:0] wb_flushed;

  always_comb begin
    for (int port = 0; port < NumStatusPorts; port++) begin
      status_flushed[port] = flush_hits(flush_o, status_i[port].rob_id);
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      wb_in_window[bank] = id_live(vrf_wb_i[bank].rob_id, head_q, tail_q);
      wb_flushed[bank]   = flush_hits(flush_o, vrf_wb_i[bank].rob_id);
    end
  end

  always_comb begin
    event_stray   = 1'b0;
    status_twice  = 1'b0;
    wb_unexpected = 1'b0;
    for (int port = 0; port < NumStatusPorts; port++) begin
      if (status_valid_i[port] && !status_live[port] && !status_flushed[port]) begin
        event_stray = 1'b1;
      end
      if (status_live[port] && status_seen_q[index_t'(status_i[port].rob_id)]) begin
        status_twice = 1'b1;
      end
      for (int other = port + 1; other < NumStatusPorts; other++) begin
        if (status_live[port] && status_live[other] &&
            status_i[port].rob_id == status_i[other].rob_id) begin
          status_twice = 1'b1;
        end
      end
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (vrf_wb_i[bank].valid && !wb_in_window[bank] && !wb_flushed[bank]) begin
        event_stray = 1'b1;
      end
      if (wb_live[bank] && !vd_write_q[index_t'(vrf_wb_i[bank].rob_id)]) begin
        wb_unexpected = 1'b1;
      end
    end
  end

  // Commits leave in id order whatever was discarded in between
  rob_id_t next_commit_id_q;
  logic    commit_in_order;
  logic    commit_opener;
  logic    commit_killed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_commit_id_q <= '0;
    end else if (commit_o.valid) begin
      next_commit_id_q <= commit_o.rob_id + rob_id_t'(1);
    end
  end

  assign commit_in_order = !commit_o.valid || commit_o.rob_id == next_commit_id_q;

  // The resolve of a tag applies before the commit of its opener in the
  // same cycle
  always_comb begin
    commit_opener = 1'b0;
    commit_killed = 1'b0;
    for (int ckpt = 0; ckpt < NumCheckpoints; ckpt++) begin
      if (commit_i && ckpt_valid_i[ckpt] && ckpt_rob_id_i[ckpt] == head_q) begin
        if (!(resolve_valid_i && resolve_tag_i == tag_t'(ckpt))) begin
          commit_opener = 1'b1;
        end
        if (kill_valid_i && !kill_all_i && kill_tag_i == tag_t'(ckpt)) begin
          commit_killed = 1'b1;
        end
      end
    end
  end

  // The host may commit an entry in the cycle its completion is taken
  assign commit_unreported = commit_i && (report_q == head_q) && !(cmpl_valid_o && cmpl_ready_i);
  assign commit_not_done   = commit_i && !entry_done[index_t'(head_q)];
  assign window_ok         = (count <= rob_id_t'(Entries)) && (reported <= count);

`ifdef FORMAL
  // Unit and host behaviour the proofs take as given
  assume property (@(posedge clk_i) !rst_ni || !event_stray);
  assume property (@(posedge clk_i) !rst_ni || !status_twice);
  assume property (@(posedge clk_i) !rst_ni || !wb_unexpected);
  assume property (@(posedge clk_i) !rst_ni || !commit_unreported);
  assume property (@(posedge clk_i) !rst_ni || !commit_opener);
  assume property (@(posedge clk_i) !rst_ni || !commit_killed);
  assume property (@(posedge clk_i) !rst_ni || !alloc_valid_i || alloc_ready_o);

  // Yosys reads these one-expression forms for the proofs
  assert property (@(posedge clk_i) !rst_ni || window_ok);
  assert property (@(posedge clk_i) !rst_ni || !commit_not_done);
  assert property (@(posedge clk_i) !rst_ni || commit_in_order);
  assert property (@(posedge clk_i) !rst_ni || !cmpl_valid_o || entry_done[index_t'(report_q)]);
`else
  // Window and pointer order
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_ok);

  // Allocation handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> alloc_ready_o);

  // Commit only of a reported entry, which is then done
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_unreported)
  else $error("ncv_rob: commit of an unreported entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_not_done);
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_in_order);

  // Nothing under an open checkpoint is committed, and the opener of a
  // killed tag never is
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_opener)
  else $error("ncv_rob: commit of a checkpoint opener");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_killed)
  else $error("ncv_rob: commit of the opener of the tag killed in the same cycle");

  // Reporting in order, of done entries only
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmpl_valid_o |-> entry_done[index_t'(report_q)] && report_q != tail_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmpl_valid_o && cmpl_ready_i && !discard_all && !discard_tail |->
                   report_d == report_q + rob_id_t'(1));

  // Status and write-back events name live entries, once each
  assert property (@(posedge clk_i) disable iff (!rst_ni) !event_stray)
  else $error("ncv_rob: status or write-back for an entry not in the window");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !status_twice)
  else $error("ncv_rob: second status for one entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wb_unexpected);

  // Flush follows a kill or trap commit by exactly one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (discard_all || discard_tail) |=> flush_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_flush |=> commit_o.flush && flush_o.all);
`endif
`endif

endmodule

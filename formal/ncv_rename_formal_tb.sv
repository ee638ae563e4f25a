// ============================================================================
// ncv_rename_formal_tb.sv
// Random run of the rename proof wrapper
// ============================================================================

module ncv_rename_formal_tb;
  import ncv_pkg::*;

  localparam int unsigned Cycles = 200_000;
  localparam int unsigned FormalCkpts = 2;
  localparam int unsigned FormalArch = 4;

  logic                 clk;
  logic                 rst_n;
  logic                 uop_valid;
  fu_e                  uop_fu;
  logic                 uop_illegal;
  logic                 uop_no_exec;
  logic                 uop_vd_write;
  areg_t                uop_vs1_base;
  areg_t                uop_vs2_base;
  areg_t                uop_vd_base;
  logic     [      2:0] uop_vd_emul;
  logic     [      2:0] uop_nf;
  tag_set_t             uop_tags;
  logic     [NumQueues-1:0] queue_ready;
  logic                 commit;
  logic                 commit_trap;
  logic                 kill_valid;
  logic                 kill_all;
  tag_t                 kill_tag;
  logic                 resolve_valid;
  tag_t                 resolve_tag;

  ncv_rename_formal u_formal (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .uop_valid_i    (uop_valid),
      .uop_fu_i       (uop_fu),
      .uop_illegal_i  (uop_illegal),
      .uop_no_exec_i  (uop_no_exec),
      .uop_vd_write_i (uop_vd_write),
      .uop_vs1_base_i (uop_vs1_base),
      .uop_vs2_base_i (uop_vs2_base),
      .uop_vd_base_i  (uop_vd_base),
      .uop_vd_emul_i  (uop_vd_emul),
      .uop_nf_i       (uop_nf),
      .uop_tags_i     (uop_tags),
      .queue_ready_i  (queue_ready),
      .commit_i       (commit),
      .commit_trap_i  (commit_trap),
      .kill_valid_i   (kill_valid),
      .kill_all_i     (kill_all),
      .kill_tag_i     (kill_tag),
      .resolve_valid_i(resolve_valid),
      .resolve_tag_i  (resolve_tag)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  // Inputs change on the falling edge and keep to the wrapper's assumptions
  int unsigned renamed;
  int unsigned commits;
  int unsigned traps;
  int unsigned kills;
  int unsigned kill_alls;
  int unsigned full_lists;

  function automatic logic [3:0] group_size(fu_e fu, logic [2:0] emul, logic [2:0] nf);
    uop_t uop;
    uop         = '0;
    uop.fu      = fu;
    uop.vd.emul = emul;
    uop.mem.nf  = nf;
    return uop_vd_nregs(uop);
  endfunction

  initial begin
    renamed       = 0;
    commits       = 0;
    traps         = 0;
    kills         = 0;
    kill_alls     = 0;
    full_lists    = 0;
    rst_n         = 1'b0;
    uop_valid     = 1'b0;
    uop_fu        = FuAlu;
    uop_illegal   = 1'b0;
    uop_no_exec   = 1'b0;
    uop_vd_write  = 1'b0;
    uop_vs1_base  = '0;
    uop_vs2_base  = '0;
    uop_vd_base   = '0;
    uop_vd_emul   = '0;
    uop_nf        = '0;
    uop_tags      = '0;
    queue_ready   = '1;
    commit        = 1'b0;
    commit_trap   = 1'b0;
    kill_valid    = 1'b0;
    kill_all      = 1'b0;
    kill_tag      = '0;
    resolve_valid = 1'b0;
    resolve_tag   = '0;

    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // Reset now and then
      if (!rst_n) begin
        rst_n = 1'b1;
      end else if ($urandom_range(0, 4999) == 0) begin
        rst_n = 1'b0;
      end

      // Micro-op with a group of at most four registers
      uop_valid    = $urandom_range(0, 2) != 0;
      uop_fu       = fu_e'($urandom_range(1, 6));
      uop_illegal  = $urandom_range(0, 31) == 0;
      uop_no_exec  = $urandom_range(0, 15) == 0;
      uop_vd_write = $urandom_range(0, 7) != 0;
      uop_vs1_base = areg_t'($urandom);
      uop_vs2_base = areg_t'($urandom);
      uop_vd_base  = areg_t'($urandom);
      do begin
        uop_vd_emul = 3'($urandom);
        uop_nf      = $urandom_range(0, 3) == 0 ? 3'($urandom) : 3'd0;
      end while (group_size(uop_fu, uop_vd_emul, uop_nf) > 4'(FormalArch));
      queue_ready = NumQueues'($urandom) | NumQueues'($urandom);

      // A tag opens only a checkpoint that is free
      uop_tags = '0;
      if ($urandom_range(0, 3) == 0) begin
        uop_tags = tag_set_t'(1) << $urandom_range(0, FormalCkpts - 1);
        uop_tags = uop_tags & ~u_formal.ckpt_valid;
      end

      // No tag resolved and killed at once
      kill_valid    = $urandom_range(0, 31) == 0;
      kill_all      = $urandom_range(0, 3) == 0;
      kill_tag      = tag_t'($urandom_range(0, FormalCkpts - 1));
      resolve_valid = $urandom_range(0, 7) == 0;
      resolve_tag   = tag_t'($urandom_range(0, FormalCkpts - 1));
      if (kill_valid && !kill_all && resolve_tag == kill_tag) begin
        resolve_valid = 1'b0;
      end

      // Commit of a held entry whose checkpoint is closed or resolving
      #1;
      commit      = rst_n && $urandom_range(0, 2) == 0 && u_formal.count != '0 &&
                    !u_formal.commit_opener;
      commit_trap = $urandom_range(0, 63) == 0;

      #1;
      renamed    += int'(rst_n && u_formal.rob_alloc_valid && u_formal.rob_alloc.vd_nregs != '0);
      commits    += int'(rst_n && commit);
      traps      += int'(rst_n && commit && commit_trap);
      kills      += int'(rst_n && u_formal.u_rename.restore_ckpt);
      kill_alls  += int'(rst_n && kill_valid && kill_all);
      full_lists += int'(rst_n && u_formal.u_rename.free_even == '0 &&
                         u_formal.u_rename.free_odd == '0);
    end

    // A run that never restores or empties the lists has not exercised
    // the checkpoint and wrap checks
    $display("rename: %0d renamed, %0d commits, %0d traps, %0d kills, %0d kill-alls,",
             renamed, commits, traps, kills, kill_alls);
    $display("rename: %0d cycles with both lists empty", full_lists);
    if (renamed == 0 || traps == 0 || kills == 0 || kill_alls == 0 || full_lists == 0) begin
      $fatal(1, "rename run did not reach restores and empty lists");
    end
    $finish;
  end

endmodule

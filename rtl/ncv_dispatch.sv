// ============================================================================
// ncv_dispatch.sv
// Dispatch skid buffer, decode and legality checks
// ============================================================================

module ncv_dispatch
  import ncv_pkg::*;
  import ncv_dispatch_pkg::*;
#(
    parameter ncv_cfg_t Cfg            = NcvCfg,
    parameter type      dispatch_req_t = ncv_dispatch_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Host dispatch
    input  logic          dispatch_valid_i,
    output logic          dispatch_ready_o,
    input  dispatch_req_t dispatch_req_i,

    // Host kill and resolve
    input logic kill_valid_i,
    input logic kill_all_i,
    input tag_t kill_tag_i,
    input logic resolve_valid_i,
    input tag_t resolve_tag_i,

    // Unit state
    input logic     vrf_init_done_i,
    input tag_set_t ckpt_valid_i,
    input flush_t   flush_i,

    // Decoded micro-op to rename
    output logic uop_valid_o,
    input  logic uop_ready_i,
    output uop_t uop_o
);

  localparam int unsigned SkidDepth = 2;

  // --------------------------------------------------------------------------
  // Kill, resolve and flush
  // --------------------------------------------------------------------------

  logic     kill_tag;
  logic     kill_ckpt;
  logic     kill_all_q;
  logic     trap_flush;
  logic     clear_all;
  tag_set_t resolve_mask;
  logic     dec_valid_q;
  uop_t     dec_uop_q;
  logic     dec_hit;
  logic     dec_discard;

  assign kill_tag  = kill_valid_i && !kill_all_i;
  assign kill_ckpt = kill_tag && ckpt_valid_i[kill_tag_i];

  // A kill-all is followed by the ROB's flush one cycle later, which must
  // spare the instruction accepted in the kill cycle. Any other flush with
  // all set comes from a trapping commit and empties the front end.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_all_q <= 1'b0;
    end else begin
      kill_all_q <= kill_valid_i && kill_all_i;
    end
  end

  assign trap_flush   = flush_i.valid && flush_i.all && !kill_all_q;
  assign clear_all    = (kill_valid_i && kill_all_i) || kill_ckpt || trap_flush;

  // Without an open checkpoint the opener is still here, and the decode
  // register holds the oldest instruction of the front end.
  assign dec_hit      = kill_tag && !kill_ckpt && dec_valid_q && dec_uop_q.tags[kill_tag_i];
  assign dec_discard  = clear_all || dec_hit;

  assign resolve_mask = resolve_valid_i ? tag_set_t'(1) << resolve_tag_i : '0;

  // --------------------------------------------------------------------------
  // Skid buffer
  // --------------------------------------------------------------------------

  logic          accept;
  logic          head_valid;
  dispatch_req_t head_req;
  tag_set_t      head_tags;
  logic          pop;

  assign accept = dispatch_valid_i && dispatch_ready_o;

  ncv_dispatch_skid #(
      .entry_t(dispatch_req_t),
      .Depth  (SkidDepth)
  ) u_skid (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (accept),
      .push_data_i    (dispatch_req_i),
      .push_tags_i    (dispatch_req_i.tags),
      .init_done_i    (vrf_init_done_i),
      .ready_o        (dispatch_ready_o),
      .head_valid_o   (head_valid),
      .head_data_o    (head_req),
      .head_tags_o    (head_tags),
      .pop_i          (pop),
      .clear_i        (dec_discard),
      .kill_valid_i   (kill_tag && !kill_ckpt),
      .kill_tag_i     (kill_tag_i),
      .resolve_valid_i(resolve_valid_i),
      .resolve_tag_i  (resolve_tag_i)
  );

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  dec_info_t info;
  uop_t      uop_next;

  ncv_dispatch_decode u_decode (
      .insn_i(head_req.insn),
      .rs1_i (head_req.rs1),
      .info_o(info)
  );

  ncv_dispatch_legal u_legal (
      .info_i  (info),
      .vtype_i (head_req.vtype),
      .vl_i    (head_req.vl),
      .vstart_i(head_req.vstart),
      .frm_i   (head_req.frm),
      .vxrm_i  (head_req.vxrm),
      .rs2_i   (head_req.rs2),
      .tags_i  (head_tags & ~resolve_mask),
      .uop_o   (uop_next)
  );

  // --------------------------------------------------------------------------
  // Decode register
  // --------------------------------------------------------------------------

  logic hold;
  logic dec_take;
  logic dec_free;

  // Nothing goes to rename in a kill or flush cycle, as rename restores its
  // map then and ROB ids are reused right after.
  assign hold     = kill_valid_i || flush_i.valid;
  assign dec_take = uop_valid_o && uop_ready_i;
  assign dec_free = !dec_valid_q || dec_take;
  assign pop      = head_valid && dec_free && !kill_valid_i && !trap_flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
      dec_uop_q   <= '0;
    end else begin
      if (dec_discard) begin
        dec_valid_q <= 1'b0;
      end else if (pop) begin
        dec_valid_q <= 1'b1;
      end else if (dec_take) begin
        dec_valid_q <= 1'b0;
      end

      if (pop) begin
        dec_uop_q <= uop_next;
      end else begin
        dec_uop_q.tags <= dec_uop_q.tags & ~resolve_mask;
      end
    end
  end

  // A resolve in the offer cycle must not open a checkpoint in rename
  always_comb begin
    uop_o      = dec_uop_q;
    uop_o.tags = dec_uop_q.tags & ~resolve_mask;
  end

  assign uop_valid_o = dec_valid_q && !hold;

  // The skid keeps its own copy of the tags, and a flush by ROB id only
  // follows a kill that was handled in its own cycle.
  logic unused_inputs;
  assign unused_inputs = ^{Cfg, flush_i.rob_id, head_req.tags};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */

  initial begin
    assert (Cfg == NcvCfg)
    else $error("ncv_dispatch: the shared types are sized for NcvCfg");
  end

  uop_t dec_uop_untagged;
  always_comb begin
    dec_uop_untagged      = dec_uop_q;
    dec_uop_untagged.tags = '0;
  end

  // Checked at the release, because a reset that is low from time zero has
  // no falling edge and the first edge in reset still samples start-up state
  a_no_output_after_reset :
  assert property (@(posedge clk_i) $rose(rst_ni) |-> !uop_valid_o && !dispatch_ready_o)
  else $error("dispatch handshake active as reset ends");

  a_no_uop_on_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_valid_i |-> !uop_valid_o)
  else $error("micro-op offered in a kill cycle");

  a_uop_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_valid_q && !dec_take && !dec_discard |=>
                   dec_valid_q && $stable(
      dec_uop_untagged
  ))
  else $error("micro-op dropped or changed while waiting for rename");

  a_tags_only_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_valid_q && !dec_take && !dec_discard |=>
                   (dec_uop_q.tags & ~$past(
      dec_uop_q.tags
  )) == '0)
  else $error("tag set grew while waiting for rename");

  a_illegal_allocates_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   uop_valid_o && (uop_o.illegal || uop_o.no_exec) |->
                   !uop_o.vd_write && !uop_o.vd_read)
  else $error("illegal or empty micro-op writes a register");

  a_no_exec_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   uop_valid_o && uop_o.no_exec |-> !uop_o.illegal)
  else $error("micro-op both illegal and empty");

  a_pop_into_free_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> dec_free && !dec_discard)
  else $error("decode register overwritten");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

// ============================================================================
// ncv_mem_ldold.sv
// Old destination reads ahead of the load read-out
// ============================================================================

module ncv_mem_ldold
  import ncv_pkg::*;
  import ncv_mem_pkg::*;
#(
    parameter  ncv_cfg_t Cfg   = NcvCfg,
    localparam type      rel_t = logic  [$clog2(Cfg.rob_entries):0]
) (
    input logic clk_i,
    input logic rst_ni,

    // Load table
    input rel_t   count_i,
    input logic   head_pop_i,
    input logic   load_flush_i,
    input rel_t   flush_rel_i,
    input flush_t flush_i,

    // Load at the reader, relative to the table head
    output rel_t                   rel_o,
    input  rob_id_t                rob_id_i,
    input  logic                   vd_read_i,
    input  logic    [         3:0] nregs_i,
    input  logic    [         2:0] nf_i,
    input  logic    [         1:0] reg_shift_i,
    input  preg_t   [MaxGroup-1:0] vd_old_preg_i,

    // Beats written, one cycle after their broadcast
    input logic [NumPhysRegs-1:0] stored0_i,
    input logic [NumPhysRegs-1:0] stored1_i,

    // VRF read port
    output logic        rd_valid_o,
    output vrf_rd_req_t rd_req_o,
    input  logic        rd_gnt_i,
    input  logic        rd_rsp_valid_i,
    input  vrf_rd_rsp_t rd_rsp_i,

    // Oldest queued beat
    input  logic      pop_i,
    output logic      ready_o,
    output old_beat_t head_o
);

  localparam int unsigned OldDepth = 4;
  localparam int unsigned OldPtrW = $clog2(OldDepth);

  typedef struct packed {
    logic    valid;
    rob_id_t rob_id;
  } rd_tag_t;

  typedef struct packed {
    logic        valid;
    rob_id_t     rob_id;
    vrf_rd_req_t req;
  } rd_slot_t;

  rel_t                             old_rel_q;
  logic        [      BeatIdxW-1:0] old_k_q;
  logic        [      BeatIdxW-1:0] old_ek_q;
  logic        [               2:0] old_field_q;
  logic                             old_field_last;
  rd_tag_t     [VrfReadLatency-1:0] old_pipe_q;
  old_beat_t   [      OldDepth-1:0] old_q;
  logic        [       OldPtrW-1:0] old_rd_q;
  logic        [         OldPtrW:0] old_count_q;
  logic        [         OldPtrW:0] old_count_d;
  logic        [         OldPtrW:0] old_inflight;
  logic                             old_active;
  logic                             old_last;
  logic                             old_written;
  logic                             old_take;
  logic                             old_fire;
  logic                             old_skip;
  logic                             old_push;
  vrf_rd_req_t                      old_req;
  rd_slot_t                         slot_q;

  assign rel_o      = old_rel_q;
  assign old_active = old_rel_q < count_i && !flush_hits(flush_i, rob_id_i);
  assign old_last   = old_k_q == BeatIdxW'({nregs_i, 1'b0} - 5'd1);
  assign old_skip   = old_active && !vd_read_i;

  always_comb begin
    old_inflight = '0;
    for (int i = 0; i < VrfReadLatency; i++) begin
      old_inflight = old_inflight + (OldPtrW + 1)'(old_pipe_q[i].valid);
    end
  end

  // Beats go in the read-out order, field by field within each beat of
  // a segment load
  assign old_field_last = old_field_q == nf_i;
  assign old_req.preg   = vd_old_preg_i[3'(old_field_q<<reg_shift_i)+3'(old_ek_q[BeatIdxW-1:1])];
  assign old_req.beat   = old_ek_q[0];

  // Loads leave the issue queue before their old destination is written,
  // so each old beat waits here until the scoreboard has it stored. The
  // producer is older than the load and never waits on the table behind it.
  assign old_written    = old_req.beat ? stored1_i[old_req.preg] : stored0_i[old_req.preg];

  // Request slot
  // The slot holds the next read so that the VRF request comes from a
  // register. The queue room is tested as the slot fires, which keeps one
  // beat per cycle with four queue entries.
  assign rd_valid_o     = slot_q.valid && (old_count_q + old_inflight < (OldPtrW + 1)'(OldDepth));
  assign rd_req_o       = slot_q.req;
  assign old_fire       = rd_valid_o && rd_gnt_i;
  assign old_take       = old_active && vd_read_i && old_written && (!slot_q.valid || old_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (old_take) begin
      slot_q <= '{valid: 1'b1, rob_id: rob_id_i, req: old_req};
    end else if (old_fire || flush_hits(flush_i, slot_q.rob_id)) begin
      slot_q.valid <= 1'b0;
    end
  end

  // Reader position, relative to the table head. A load without an old
  // destination can leave the table before the reader has stepped over it.
  rel_t rel_step;
  logic reader_flush;

  // Flushes hit a suffix in program order, so the reader's load is flushed
  // exactly when its own ROB ID is hit. An idle reader past the last load
  // follows every flush. This keeps the flush search off the reader state.
  assign rel_step     = rel_t'(head_pop_i && old_rel_q != '0);
  assign reader_flush = load_flush_i && (old_rel_q == count_i || flush_hits(flush_i, rob_id_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_rel_q   <= '0;
      old_k_q     <= '0;
      old_ek_q    <= '0;
      old_field_q <= '0;
    end else begin
      if (reader_flush) begin
        old_rel_q   <= flush_rel_i - rel_t'(head_pop_i);
        old_k_q     <= '0;
        old_ek_q    <= '0;
        old_field_q <= '0;
      end else if (head_pop_i && old_rel_q == '0) begin
        old_k_q     <= '0;
        old_ek_q    <= '0;
        old_field_q <= '0;
      end else if (old_skip || (old_take && old_last)) begin
        old_rel_q   <= old_rel_q + rel_t'(1) - rel_step;
        old_k_q     <= '0;
        old_ek_q    <= '0;
        old_field_q <= '0;
      end else begin
        old_rel_q <= old_rel_q - rel_step;
        if (old_take) begin
          old_k_q     <= old_k_q + BeatIdxW'(1);
          old_ek_q    <= old_ek_q + BeatIdxW'(old_field_last);
          old_field_q <= old_field_last ? 3'd0 : old_field_q + 3'd1;
        end
      end
    end
  end

  // A flush clears each read as it moves one stage on. The tag of an idle
  // stage is stale, so the test must use the read that moves, never the
  // one it replaces.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_pipe_q <= '0;
    end else begin
      old_pipe_q[0] <= '{
          valid: old_fire && !flush_hits(flush_i, slot_q.rob_id),
          rob_id: slot_q.rob_id
      };
      for (int i = 1; i < VrfReadLatency; i++) begin
        old_pipe_q[i] <= '{
            valid: old_pipe_q[i-1].valid && !flush_hits(flush_i, old_pipe_q[i-1].rob_id),
            rob_id: old_pipe_q[i-1].rob_id
        };
      end
    end
  end

  // Old beat queue. A flush removes its youngest entries.
  logic [OldPtrW:0] old_keep;

  assign old_push = old_pipe_q[VrfReadLatency-1].valid && !flush_hits(
      flush_i, old_pipe_q[VrfReadLatency-1].rob_id
  );

  always_comb begin
    old_keep = old_count_q;
    for (int i = OldDepth - 1; i >= 0; i--) begin
      if ((OldPtrW + 1)'(i) < old_count_q && flush_hits(
              flush_i, old_q[old_rd_q+OldPtrW'(i)].rob_id
          )) begin
        old_keep = (OldPtrW + 1)'(i);
      end
    end
    old_count_d = old_keep - (OldPtrW + 1)'(pop_i) + (OldPtrW + 1)'(old_push);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_rd_q    <= '0;
      old_count_q <= '0;
    end else begin
      old_rd_q    <= old_rd_q + OldPtrW'(pop_i);
      old_count_q <= old_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (old_push) begin
      old_q[old_rd_q+OldPtrW'(old_keep)] <= '{
          data: rd_rsp_i.data,
          poison: rd_rsp_i.poison,
          rob_id: old_pipe_q[VrfReadLatency-1].rob_id
      };
    end
  end

  assign ready_o = old_count_q != '0;
  assign head_o  = old_q[old_rd_q];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_old_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) old_count_q <= (OldPtrW + 1)'(OldDepth))
  else $error("old destination queue overflow");

  a_old_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      old_pipe_q[VrfReadLatency-1].valid |-> rd_rsp_valid_i)
  else $error("VRF response missing");

  a_old_read_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o |-> (rd_req_o.beat ? stored1_i[rd_req_o.preg] : stored0_i[rd_req_o.preg]))
  else $error("old destination beat read before it was written");

  a_reader_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reader_flush == (load_flush_i && old_rel_q >= flush_rel_i))
  else $error("old destination reader misses a flush");

  a_pop_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> ready_o)
  else $error("old destination beat taken from an empty queue");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

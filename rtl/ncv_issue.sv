// ============================================================================
// ncv_issue.sv
// Issue queues, beat scoreboard and pipe sequencers
// ============================================================================

module ncv_issue
  import ncv_pkg::*;
#(
    parameter ncv_cfg_t Cfg = NcvCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Renamed micro-ops
    input  logic                    issue_valid_i,
    output logic  [  NumQueues-1:0] queue_ready_o,
    input  ruop_t                   issue_uop_i,
    input  logic  [NumPhysRegs-1:0] preg_alloc_i,

    // Write-back and flush
    input vrf_wb_t [NumBanks-1:0] vrf_wb_i,
    input flush_t                 flush_i,

    // VRF read ports 0 .. NumIssueRdPorts-1
    output logic        [NumIssueRdPorts-1:0] vrf_rd_valid_o,
    output vrf_rd_req_t [NumIssueRdPorts-1:0] vrf_rd_req_o,
    input  logic        [NumIssueRdPorts-1:0] vrf_rd_gnt_i,
    input  logic        [NumIssueRdPorts-1:0] vrf_rd_rsp_valid_i,
    input  vrf_rd_rsp_t [NumIssueRdPorts-1:0] vrf_rd_rsp_i,

    // Operand streams
    output logic       alu_beat_valid_o,
    input  logic       alu_beat_ready_i,
    output opnd_beat_t alu_beat_o,
    output logic       mul_beat_valid_o,
    input  logic       mul_beat_ready_i,
    output opnd_beat_t mul_beat_o,
    output logic       fpu_beat_valid_o,
    input  logic       fpu_beat_ready_i,
    output opnd_beat_t fpu_beat_o,

    // Whole-instruction issue
    output logic  perm_valid_o,
    input  logic  perm_ready_i,
    output ruop_t perm_uop_o,
    output logic  agu_valid_o,
    input  logic  agu_ready_i,
    output ruop_t agu_uop_o,

    // Store data
    output logic        store_beat_valid_o,
    input  logic        store_beat_ready_i,
    output store_beat_t store_beat_o,

    // Beats written, for the old destination reads of loads
    output logic [NumPhysRegs-1:0] stored0_o,
    output logic [NumPhysRegs-1:0] stored1_o,

    // Selection events, one per queue (observed by the testbench)
    output logic    [NumQueues-1:0] select_valid_o,
    output rob_id_t [NumQueues-1:0] select_rob_id_o
);

  import ncv_issue_pkg::*;

  // --------------------------------------------------------------------------
  // Configuration check
  // --------------------------------------------------------------------------

  // Queue depth, stream buffer depth and sequencer slots follow Cfg. The
  // other sizes are those of the shared types.
  if (Cfg.vlen != Vlen || Cfg.lanes != NumLanes || Cfg.phys_regs != NumPhysRegs ||
      Cfg.issue_queues != NumQueues) begin : g_cfg_check
    $error("ncv_issue: Cfg does not match the ncv_pkg widths");
  end

  if (Cfg.queue_entries < 2 || Cfg.stream_beats < 2 || Cfg.sequencer_slots < 2) begin : g_size_check
    $error("ncv_issue: queue entries, stream beats and sequencer slots must be at least two");
  end

  localparam int unsigned PipeAlu = 0;
  localparam int unsigned PipeMul = 1;
  localparam int unsigned PipeFpu = 2;
  localparam int unsigned NumPipes = 3;

  localparam int unsigned Entries = Cfg.queue_entries;
  localparam int unsigned IdxW = $clog2(Entries);
  localparam int unsigned StreamBeats = Cfg.stream_beats;

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------

  preg_vec_t written0;
  preg_vec_t written1;
  preg_vec_t stored0;
  preg_vec_t stored1;
  preg_vec_t issued;

  preg_vec_t issued_set;

  assign stored0_o = stored0;
  assign stored1_o = stored1;

  ncv_issue_scoreboard u_scoreboard (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (preg_alloc_i),
      .wb_i        (vrf_wb_i),
      .issued_set_i(issued_set),
      .written0_o  (written0),
      .written1_o  (written1),
      .stored0_o   (stored0),
      .stored1_o   (stored1),
      .issued_o    (issued)
  );

  // --------------------------------------------------------------------------
  // Queue entry from rename
  // --------------------------------------------------------------------------

  queue_key_t                   new_key;
  queue_entry_t                 new_entry;
  queue_e                       new_queue;
  logic                         new_streamed;
  logic                         new_live;
  logic         [NumQueues-1:0] insert;

  assign new_queue        = fu_queue(issue_uop_i.uop.fu);
  assign new_streamed     = new_queue == QueueInt || new_queue == QueueMulFp;

  assign new_key.rob_id   = issue_uop_i.rob_id;
  assign new_key.need_all = need_all(issue_uop_i);
  assign new_key.first    = new_streamed ? need_first(issue_uop_i) : '0;
  assign new_key.pipe     = issue_uop_i.uop.fu == FuFpu || issue_uop_i.uop.fu == FuStore;
  assign new_entry.ruop   = issue_uop_i;
  assign new_entry.info   = seq_info(issue_uop_i.uop);

  assign new_live         = issue_valid_i && !flush_hits(flush_i, issue_uop_i.rob_id);

  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_insert
    assign insert[queue] = new_live && new_queue == queue_e'(queue);
  end

  // --------------------------------------------------------------------------
  // Queues
  // --------------------------------------------------------------------------

  logic       [NumQueues-1:0][        1:0] pipe_avail;
  logic       [NumQueues-1:0]              cand_valid;
  queue_key_t [NumQueues-1:0]              cand_key;
  logic       [NumQueues-1:0][Entries-1:0] read;
  logic       [NumQueues-1:0][   IdxW-1:0] free_idx;
  logic       [NumQueues-1:0]              take;
  logic       [ NumPipes-1:0]              seq_ready;
  logic                                    store_ready;

  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_queue
    localparam bit Streamed = queue == QueueInt || queue == QueueMulFp;

    // Streamed entries need an issued producer for every source register
    // and beat 0 of each stream. The others need every source beat stored,
    // one cycle after its broadcast, which keeps the write-back ports off
    // the permutation and address unit hand-off. A streamed entry counts as
    // chaining until its sources are stored, one cycle longer than the
    // broadcast would allow, so that its hold rule reads registers only.
    ncv_issue_queue #(
        .Entries    (Entries),
        .InOrder    (queue == QueueLdSt),
        .FirstBeats (Streamed),
        .HoldChained(Streamed),
        .HoldOffer  (queue == QueuePerm || queue == QueueLdSt)
    ) u_queue (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .insert_i      (insert[queue]),
        .key_i         (new_key),
        .ready_o       (queue_ready_o[queue]),
        .free_idx_o    (free_idx[queue]),
        .flush_i       (flush_i),
        .source_ready_i(Streamed ? issued : (stored0 & stored1)),
        .stored0_i     (stored0),
        .wb_i          (vrf_wb_i),
        .incomplete_i  (~(stored0 & stored1)),
        .pipe_avail_i  (pipe_avail[queue]),
        .cand_valid_o  (cand_valid[queue]),
        .cand_key_o    (cand_key[queue]),
        .read_o        (read[queue]),
        .take_i        (take[queue])
    );
  end

  // Streamed queues only offer an entry to a sequencer that can load it, so
  // the offer is the hand-off
  assign pipe_avail[QueueInt]   = {1'b0, seq_ready[PipeAlu]};
  assign pipe_avail[QueueMulFp] = {seq_ready[PipeFpu], seq_ready[PipeMul]};
  assign pipe_avail[QueuePerm]  = 2'b01;
  assign pipe_avail[QueueLdSt]  = {store_ready, 1'b1};

  assign take[QueueInt]         = cand_valid[QueueInt];
  assign take[QueueMulFp]       = cand_valid[QueueMulFp];
  assign take[QueuePerm]        = cand_valid[QueuePerm] && perm_ready_i;
  assign take[QueueLdSt]        = cand_valid[QueueLdSt] && agu_ready_i;

  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_select
    assign select_valid_o[queue]  = take[queue];
    assign select_rob_id_o[queue] = cand_key[queue].rob_id;
  end

  // --------------------------------------------------------------------------
  // Payloads
  // --------------------------------------------------------------------------

  queue_entry_t int_entry;
  queue_entry_t mulfp_entry;

  ncv_issue_payload #(
      .Entries(Entries),
      .data_t (queue_entry_t)
  ) u_int_payload (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (insert[QueueInt]),
      .wr_idx_i (free_idx[QueueInt]),
      .wr_data_i(new_entry),
      .read_i   (read[QueueInt]),
      .rd_data_o(int_entry)
  );

  ncv_issue_payload #(
      .Entries(Entries),
      .data_t (queue_entry_t)
  ) u_mulfp_payload (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (insert[QueueMulFp]),
      .wr_idx_i (free_idx[QueueMulFp]),
      .wr_data_i(new_entry),
      .read_i   (read[QueueMulFp]),
      .rd_data_o(mulfp_entry)
  );

  // The permutation and address units decode the micro-op in the cycle they
  // take it. The address unit payload is read through the registered head of
  // its in-order queue, so its micro-op starts at flops.
  ncv_issue_payload #(
      .Entries(Entries),
      .data_t (ruop_t)
  ) u_perm_payload (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (insert[QueuePerm]),
      .wr_idx_i (free_idx[QueuePerm]),
      .wr_data_i(issue_uop_i),
      .read_i   (read[QueuePerm]),
      .rd_data_o(perm_uop_o)
  );

  ncv_issue_payload #(
      .Entries(Entries),
      .data_t (ruop_t)
  ) u_ldst_payload (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (insert[QueueLdSt]),
      .wr_idx_i (free_idx[QueueLdSt]),
      .wr_data_i(issue_uop_i),
      .read_i   (read[QueueLdSt]),
      .rd_data_o(agu_uop_o)
  );

  assign perm_valid_o = cand_valid[QueuePerm];
  assign agu_valid_o  = cand_valid[QueueLdSt];

  // Producers are marked issued as they leave their queue, loads when the
  // AGU takes them
  always_comb begin
    issued_set = '0;
    if (take[QueueInt]) issued_set |= dest_vec(int_entry.ruop);
    if (take[QueueMulFp]) issued_set |= dest_vec(mulfp_entry.ruop);
    if (take[QueuePerm]) issued_set |= dest_vec(perm_uop_o);
    if (take[QueueLdSt]) issued_set |= dest_vec(agu_uop_o);
  end

  // --------------------------------------------------------------------------
  // Pipe sequencers
  // --------------------------------------------------------------------------

  logic       [NumPipes-1:0] seq_in_valid;
  seq_instr_t [NumPipes-1:0] seq_in;
  logic       [NumPipes-1:0] seq_beat_valid;
  logic       [NumPipes-1:0] seq_beat_ready;
  opnd_beat_t [NumPipes-1:0] seq_beat;

  assign seq_in_valid[PipeAlu]   = take[QueueInt];
  assign seq_in[PipeAlu]         = seq_instr(int_entry);
  assign seq_in_valid[PipeMul]   = take[QueueMulFp] && !cand_key[QueueMulFp].pipe;
  assign seq_in[PipeMul]         = seq_instr(mulfp_entry);
  assign seq_in_valid[PipeFpu]   = take[QueueMulFp] && cand_key[QueueMulFp].pipe;
  assign seq_in[PipeFpu]         = seq_instr(mulfp_entry);

  assign seq_beat_ready[PipeAlu] = alu_beat_ready_i;
  assign seq_beat_ready[PipeMul] = mul_beat_ready_i;
  assign seq_beat_ready[PipeFpu] = fpu_beat_ready_i;

  // The sources of an element group share a bank. The FPU streams hold two
  // beats more than the others so that each can lead the next by the beat
  // that puts it on its own bank, which four beats and two reads in flight
  // do not allow.
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_seq
    localparam int unsigned Port = pipe * PortsPerPipe;
    localparam int unsigned Depth = (pipe == PipeFpu) ? StreamBeats + 2 : StreamBeats;

    ncv_issue_seq #(
        .Slots      (Cfg.sequencer_slots),
        .StreamDepth(Depth)
    ) u_seq (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .in_valid_i    (seq_in_valid[pipe]),
        .in_ready_o    (seq_ready[pipe]),
        .in_instr_i    (seq_in[pipe]),
        .flush_i       (flush_i),
        .stored0_i     (stored0),
        .stored1_i     (stored1),
        .wb_i          (vrf_wb_i),
        .rd_valid_o    (vrf_rd_valid_o[Port+:PortsPerPipe]),
        .rd_req_o      (vrf_rd_req_o[Port+:PortsPerPipe]),
        .rd_gnt_i      (vrf_rd_gnt_i[Port+:PortsPerPipe]),
        .rd_rsp_valid_i(vrf_rd_rsp_valid_i[Port+:PortsPerPipe]),
        .rd_rsp_i      (vrf_rd_rsp_i[Port+:PortsPerPipe]),
        .beat_valid_o  (seq_beat_valid[pipe]),
        .beat_ready_i  (seq_beat_ready[pipe]),
        .beat_o        (seq_beat[pipe])
    );
  end

  assign alu_beat_valid_o = seq_beat_valid[PipeAlu];
  assign alu_beat_o       = seq_beat[PipeAlu];
  assign mul_beat_valid_o = seq_beat_valid[PipeMul];
  assign mul_beat_o       = seq_beat[PipeMul];
  assign fpu_beat_valid_o = seq_beat_valid[PipeFpu];
  assign fpu_beat_o       = seq_beat[PipeFpu];

  // --------------------------------------------------------------------------
  // Store data
  // --------------------------------------------------------------------------

  ncv_issue_store_seq #(
      .BeatDepth(StreamBeats)
  ) u_store_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (take[QueueLdSt] && cand_key[QueueLdSt].pipe),
      .push_desc_i   (store_desc(agu_uop_o)),
      .ready_o       (store_ready),
      .flush_i       (flush_i),
      .stored0_i     (stored0),
      .stored1_i     (stored1),
      .wb_i          (vrf_wb_i),
      .rd_valid_o    (vrf_rd_valid_o[VrfRdStore]),
      .rd_req_o      (vrf_rd_req_o[VrfRdStore]),
      .rd_gnt_i      (vrf_rd_gnt_i[VrfRdStore]),
      .rd_rsp_valid_i(vrf_rd_rsp_valid_i[VrfRdStore]),
      .rd_rsp_i      (vrf_rd_rsp_i[VrfRdStore]),
      .beat_valid_o  (store_beat_valid_o),
      .beat_ready_i  (store_beat_ready_i),
      .beat_o        (store_beat_o)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (issue_valid_i |-> queue_ready_o[new_queue])
  else $error("rename wrote a full queue");

  assert property (issue_valid_i |-> !issue_uop_i.uop.illegal && !issue_uop_i.uop.no_exec)
  else $error("an instruction that allocates nothing reached the issue unit");

  assert property (take[QueueLdSt] && cand_key[QueueLdSt].pipe |-> store_ready)
  else $error("store handed to the AGU without store-data room");

  assert property (agu_valid_o |-> agu_uop_o.rob_id == cand_key[QueueLdSt].rob_id)
  else $error("AGU micro-op is not the selected entry");

  assert property (perm_valid_o |-> perm_uop_o.rob_id == cand_key[QueuePerm].rob_id)
  else $error("permutation micro-op is not the selected entry");

  // Checked against the decoded scoreboard, which the streams do not use
  for (genvar port = 0; port < NumIssueRdPorts; port++) begin : g_read_checks
    assert property (vrf_rd_valid_o[port] |->
                     (vrf_rd_req_o[port].beat ? written1[vrf_rd_req_o[port].preg] :
                                                written0[vrf_rd_req_o[port].preg]))
    else $error("read requested for an unwritten beat");
  end
`endif

endmodule

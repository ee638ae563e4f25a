// ============================================================================
// ncv_agu.sv
// Element address generation and micro-TLB
// ============================================================================

module ncv_agu
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
#(
    parameter ncv_cfg_t Cfg       = NcvCfg,
    parameter type      mmu_req_t = ncv_mmu_req_t,
    parameter type      mmu_rsp_t = ncv_mmu_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Instruction from the load-store queue
    input  logic  uop_valid_i,
    output logic  uop_ready_o,
    // The source groups are read by the indexed forms, which are not generated
    /* verilator lint_off UNUSEDSIGNAL */
    input  ruop_t uop_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // VRF read port (index and mask)
    output logic        rd_valid_o,
    output vrf_rd_req_t rd_req_o,
    input  logic        rd_gnt_i,
    input  logic        rd_rsp_valid_i,
    input  vrf_rd_rsp_t rd_rsp_i,

    // MMU
    output logic     mmu_req_valid_o,
    input  logic     mmu_req_ready_i,
    output mmu_req_t mmu_req_o,
    input  logic     mmu_rsp_valid_i,
    input  mmu_rsp_t mmu_rsp_i,
    input  logic     tlb_flush_i,

    // Memory engines
    output logic            lsu_req_valid_o,
    input  logic            lsu_req_ready_i,
    output lsu_xfer_t       lsu_req_o,
    input  lsu_rsp_t        lsu_rsp_i,
    output logic            row_alloc_valid_o,
    output logic      [2:0] row_alloc_count_o,

    input flush_t flush_i
);

  localparam int unsigned BurstBeats = 4;
  localparam int unsigned MaxWinBeats = MaxGroup * BeatsPerReg + 1;
  localparam int unsigned VbeatW = $clog2(MaxWinBeats);
  localparam int unsigned ByteW = 14;
  localparam int unsigned MaskWords = Vlen / LaneBits;
  localparam int unsigned GroupBytes = MaxGroup * Vlen / 8;
  localparam int unsigned Chunks = GroupBytes / BeatBytes;

  // ==========================================================================
  // Instruction intake
  // ==========================================================================

  logic                  cur_valid_q;
  uop_t                  uop;
  logic                  accept;
  logic                  is_store_in;
  logic      [ByteW-1:0] start_byte;
  logic      [ByteW-1:0] end_byte;
  logic      [ByteW-1:0] first_pos;
  logic      [ByteW-1:0] end_pos;
  logic      [ByteW-6:0] first_beat_in;
  logic      [ByteW-6:0] end_beat_in;
  logic                  supported_in;
  logic                  strided_in;
  logic                  unit_in;
  logic                  empty_in;
  logic      [ Vlen-1:0] window_in;
  lsu_insn_t             hdr_in;

  assign uop         = uop_i.uop;
  assign uop_ready_o = !cur_valid_q;
  assign accept      = uop_valid_i && uop_ready_o;
  assign is_store_in = (uop.fu == FuStore);

  // Byte window relative to the aligned base
  always_comb begin
    start_byte    = ByteW'(uop.vstart) << uop.vd.eew;
    end_byte      = ByteW'(uop.vl) << uop.vd.eew;
    first_pos     = ByteW'(uop.scalar[4:0]) + start_byte;
    end_pos       = ByteW'(uop.scalar[4:0]) + end_byte;
    first_beat_in = first_pos[ByteW-1:5];
    end_beat_in   = end_pos[ByteW-1:5] + (ByteW - 5)'(end_pos[4:0] != '0);
    strided_in    = (uop.mem.mop == MopStrided) && (uop.mem.nf == '0);
    empty_in      = (end_pos <= first_pos);
    unit_in       = (uop.mem.mop == MopUnit) && (uop.mem.kind == UnitWhole || uop.mem.nf == '0);
    supported_in  = unit_in || strided_in;
  end

  logic [Vlen-1:0] from_vstart;
  logic [Vlen-1:0] from_vl;

  ncv_agu_thermo #(
      .Width (Vlen),
      .ValueW(VlW)
  ) u_from_vstart (
      .value_i(VlW'(uop.vstart)),
      .ge_o   (from_vstart)
  );

  ncv_agu_thermo #(
      .Width (Vlen),
      .ValueW(VlW)
  ) u_from_vl (
      .value_i(uop.vl),
      .ge_o   (from_vl)
  );

  assign window_in = from_vstart & ~from_vl;

  always_comb begin
    hdr_in              = '0;
    hdr_in.rob_id       = uop_i.rob_id;
    hdr_in.is_store     = is_store_in;
    hdr_in.mop          = uop.mem.mop;
    hdr_in.kind         = uop.mem.kind;
    hdr_in.nf           = uop.mem.nf;
    hdr_in.eew          = uop.vd.eew;
    hdr_in.vl           = uop.vl;
    hdr_in.vstart       = uop.vstart;
    hdr_in.masked       = uop.masked;
    hdr_in.vta          = uop.vta;
    hdr_in.vma          = uop.vma;
    hdr_in.vd_read      = uop.vd_read;
    hdr_in.nregs        = uop_vd_nregs(uop);
    hdr_in.vd_preg      = uop_i.vd_preg;
    hdr_in.vd_old_preg  = uop_i.vd_old_preg;
    hdr_in.mask         = '1;
    hdr_in.base_offset  = uop.scalar[4:0];
    hdr_in.stride_low   = uop.scalar2[6:0];
    hdr_in.stride_small = ($signed(uop.scalar2) >= -64'sd64) && ($signed(uop.scalar2) < 64'sd64);
    if (supported_in && !empty_in && !strided_in) begin
      hdr_in.first_beat = 6'(first_beat_in);
      hdr_in.row_count  = 7'(end_beat_in - first_beat_in);
    end
  end

  // ==========================================================================
  // Current instruction
  // ==========================================================================

  lsu_insn_t              hdr_q;
  logic                   single_q;
  logic                   unsupported_q;
  logic                   strided_q;
  preg_t                  v0_preg_q;
  logic      [VaddrW-1:0] vaddr_q;
  logic      [VbeatW-1:0] vbeat_q;
  logic      [       6:0] left_q;
  logic                   hdr_sent_q;
  logic                   gen_done_q;
  logic                   fault_q;

  logic                   flush_cur;
  logic                   last_load;
  logic                   fault_load;
  logic                   gen_fire;
  logic                   hdr_fire;
  logic      [       2:0] burst_beats;
  logic                   final_burst;
  logic                   poison_kind;

  assign flush_cur = cur_valid_q && flush_hits(flush_i, hdr_q.rob_id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      hdr_sent_q  <= 1'b0;
      gen_done_q  <= 1'b0;
      fault_q     <= 1'b0;
    end else if (accept) begin
      cur_valid_q <= !flush_hits(flush_i, uop_i.rob_id);
      hdr_sent_q  <= 1'b0;
      gen_done_q  <= 1'b0;
      fault_q     <= 1'b0;
    end else begin
      if (last_load || flush_cur) cur_valid_q <= 1'b0;
      if (hdr_fire) hdr_sent_q <= 1'b1;
      if (gen_fire && final_burst) gen_done_q <= 1'b1;
      if (fault_load || (gen_fire && poison_kind)) fault_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      hdr_q         <= hdr_in;
      single_q      <= !supported_in || empty_in;
      unsupported_q <= !supported_in;
      strided_q     <= strided_in;
      v0_preg_q     <= uop_i.v0_preg;
      vaddr_q       <= (uop.scalar + VaddrW'(start_byte)) & ~VaddrW'(BeatBytes - 1);
      vbeat_q       <= VbeatW'(first_beat_in);
      left_q        <= hdr_in.row_count;
    end else if (gen_fire) begin
      // Every burst but the last ends on a 128-byte boundary
      vaddr_q <= {vaddr_q[VaddrW-1:7] + 1'b1, 7'd0};
      vbeat_q <= vbeat_q + VbeatW'(burst_beats);
      left_q  <= left_q - 7'(burst_beats);
    end
  end

  // ==========================================================================
  // Mask read and activity
  // ==========================================================================

  typedef struct packed {
    logic valid;
    logic beat;
  } rd_track_t;

  rd_track_t [VrfReadLatency-1:0] rd_pipe_q;
  logic      [               1:0] rd_count_q;
  logic      [               1:0] rsp_count_q;
  logic                           mask_calc_q;
  logic                           mask_ready_q;
  logic      [          Vlen-1:0] mask_q;
  logic      [     MaskWords-1:0] word_poison_q;
  logic      [          Vlen-1:0] elem_live_q;
  logic      [   MaxWinBeats-1:0] beat_live_q;
  logic      [   MaxWinBeats-1:0] beat_poison_q;
  logic                           rd_fire;
  logic                           rsp_take;

  assign rd_valid_o    = cur_valid_q && hdr_q.masked && !single_q && (rd_count_q != 2'd2);
  assign rd_req_o.preg = v0_preg_q;
  assign rd_req_o.beat = rd_count_q[0];
  assign rd_fire       = rd_valid_o && rd_gnt_i && !flush_cur;
  assign rsp_take      = rd_pipe_q[VrfReadLatency-1].valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pipe_q    <= '0;
      rd_count_q   <= '0;
      rsp_count_q  <= '0;
      mask_calc_q  <= 1'b0;
      mask_ready_q <= 1'b0;
    end else begin
      rd_pipe_q <= {
        rd_pipe_q[VrfReadLatency-2:0], rd_track_t'{valid: rd_fire, beat: rd_req_o.beat}
      };
      mask_calc_q <= rsp_take && (rsp_count_q == 2'd1);
      if (mask_calc_q) mask_ready_q <= 1'b1;
      if (rd_fire) rd_count_q <= rd_count_q + 1'b1;
      if (rsp_take) rsp_count_q <= rsp_count_q + 1'b1;
      if (flush_cur) begin
        rd_pipe_q   <= '0;
        mask_calc_q <= 1'b0;
      end
      if (accept) begin
        rd_count_q   <= '0;
        rsp_count_q  <= '0;
        mask_ready_q <= !uop.masked || !supported_in || empty_in;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) begin
      if (rd_pipe_q[VrfReadLatency-1].beat) begin
        mask_q[Vlen-1:BeatBits]                <= rd_rsp_i.data;
        word_poison_q[MaskWords-1:MaskWords/2] <= rd_rsp_i.poison;
      end else begin
        mask_q[BeatBits-1:0]           <= rd_rsp_i.data;
        word_poison_q[MaskWords/2-1:0] <= rd_rsp_i.poison;
      end
    end
  end

  // Element and byte activity. An element whose mask bit sits in a poisoned
  // word counts as active, because it must fault rather than be skipped.
  logic [       Vlen-1:0] elem_masked;
  logic [       Vlen-1:0] elem_poison;
  logic [ GroupBytes-1:0] byte_live;
  logic [ GroupBytes-1:0] byte_poison;
  logic [  BeatBytes-1:0] low_part;
  logic [MaxWinBeats-1:0] beat_live_d;
  logic [MaxWinBeats-1:0] beat_poison_d;

  always_comb begin
    for (int e = 0; e < Vlen; e++) begin
      elem_poison[e] = elem_live_q[e] && word_poison_q[e/LaneBits];
      elem_masked[e] = elem_live_q[e] && (mask_q[e] || word_poison_q[e/LaneBits]);
    end
    for (int b = 0; b < GroupBytes; b++) begin
      byte_live[b]   = elem_masked[b>>hdr_q.eew];
      byte_poison[b] = elem_poison[b>>hdr_q.eew];
    end
    for (int j = 0; j < BeatBytes; j++) begin
      low_part[j] = (6'(j) + 6'(hdr_q.base_offset)) < 6'(BeatBytes);
    end
  end

  // Virtual beat v holds the top of data-group chunk v-1 and the bottom of
  // chunk v when the base is not aligned
  always_comb begin
    for (int v = 0; v < MaxWinBeats; v++) begin
      beat_live_d[v]   = 1'b0;
      beat_poison_d[v] = 1'b0;
      if (v < Chunks) begin
        beat_live_d[v] |= |(byte_live[BeatBytes*v+:BeatBytes] & low_part);
        beat_poison_d[v] |= |(byte_poison[BeatBytes*v+:BeatBytes] & low_part);
      end
      if (v > 0) begin
        beat_live_d[v] |= |(byte_live[BeatBytes*(v-1)+:BeatBytes] & ~low_part);
        beat_poison_d[v] |= |(byte_poison[BeatBytes*(v-1)+:BeatBytes] & ~low_part);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      elem_live_q <= window_in;
    end else if (mask_calc_q) begin
      elem_live_q   <= elem_masked;
      beat_live_q   <= beat_live_d;
      beat_poison_q <= beat_poison_d;
    end
  end

  // ==========================================================================
  // Burst generation
  // ==========================================================================

  logic        [           2:0] room;
  logic        [    VaddrW-1:0] gen_vaddr;
  logic                         stride_valid;
  logic                         stride_take;
  logic        [    VaddrW-1:0] stride_vaddr;
  logic                         stride_live;
  logic                         stride_poison;
  elem_idx_t                    stride_low_elem;
  elem_idx_t                    stride_first;
  logic                         stride_upper;
  logic                         stride_final;
  logic        [BurstBeats-1:0] span;
  logic        [BurstBeats-1:0] span_live;
  logic        [BurstBeats-1:0] span_poison;
  logic                         burst_live;
  logic                         burst_poison;
  logic signed [RegOffsetW-1:0] reg_offset;
  logic        [         VlW:0] first_elem;
  logic        [      Vlen-1:0] from_first;
  logic                         elem_found;
  elem_idx_t                    elem_low;

  assign room = 3'(BurstBeats) - 3'(vaddr_q[6:5]);
  assign burst_beats = strided_q ? 3'd1 : (7'(room) < left_q) ? room : left_q[2:0];
  assign final_burst = single_q || (strided_q ? stride_final : (left_q == 7'(burst_beats)));
  assign span = BurstBeats'((1 << burst_beats) - 1);
  assign span_live = BurstBeats'(beat_live_q >> vbeat_q) & span;
  assign span_poison = BurstBeats'(beat_poison_q >> vbeat_q) & span;
  assign burst_live = strided_q ? stride_live : !hdr_q.masked || (|span_live);
  assign burst_poison = hdr_q.masked && (strided_q ? stride_poison : |span_poison);

  // Strided requests carry their first element piece instead of an offset
  assign reg_offset = strided_q ? '0 : RegOffsetW'({vbeat_q, 5'd0}) - RegOffsetW'(hdr_q.base_offset);
  assign gen_vaddr = strided_q ? stride_vaddr : vaddr_q;

  // Lowest active element at or above the burst's first byte
  assign first_elem = (reg_offset < 0) ? '0 : (VlW + 1)'(reg_offset >>> hdr_q.eew);

  ncv_agu_thermo #(
      .Width (Vlen),
      .ValueW(VlW + 1)
  ) u_from_first (
      .value_i(first_elem),
      .ge_o   (from_first)
  );

  ncv_agu_ffs #(
      .Width(Vlen)
  ) u_ffs (
      .value_i(elem_live_q & from_first),
      .found_o(elem_found),
      .index_o(elem_low)
  );

  // --------------------------------------------------------------------------
  // Strided walk
  // --------------------------------------------------------------------------

  ncv_agu_stride u_stride (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (accept && strided_in && !empty_in && !flush_hits(flush_i, uop_i.rob_id)),
      .stop_i      (flush_cur),
      .base_i      (uop.scalar),
      .stride_i    (uop.scalar2),
      .vstart_i    (uop.vstart),
      .vl_i        (uop.vl),
      .eew_i       (uop.vd.eew),
      .mask_ready_i(mask_ready_q),
      .live_i      (elem_live_q),
      .poison_i    (elem_poison),
      .req_valid_o (stride_valid),
      .req_take_i  (stride_take),
      .req_vaddr_o (stride_vaddr),
      .req_live_o  (stride_live),
      .req_poison_o(stride_poison),
      .req_low_o   (stride_low_elem),
      .req_first_o (stride_first),
      .req_upper_o (stride_upper),
      .req_final_o (stride_final)
  );

  assign stride_take = gen_fire && strided_q && !single_q;

  // --------------------------------------------------------------------------
  // Translation
  // --------------------------------------------------------------------------

  logic                  tlb_hit;
  logic       [PpnW-1:0] tlb_ppn;
  logic                  fill_valid;
  logic       [VpnW-1:0] fill_vpn;
  logic       [PpnW-1:0] fill_ppn;
  page_size_e            fill_size;
  logic                  fill_perm_r;
  logic                  fill_perm_w;

  ncv_agu_tlb #(
      .Entries(Cfg.tlb_entries)
  ) u_tlb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_vpn_i  (gen_vaddr[VaddrW-1:PageOffsetW]),
      .lookup_store_i(hdr_q.is_store),
      .lookup_hit_o  (tlb_hit),
      .lookup_ppn_o  (tlb_ppn),
      .fill_valid_i  (fill_valid),
      .fill_vpn_i    (fill_vpn),
      .fill_ppn_i    (fill_ppn),
      .fill_size_i   (fill_size),
      .fill_perm_r_i (fill_perm_r),
      .fill_perm_w_i (fill_perm_w),
      .flush_i       (tlb_flush_i)
  );

  logic     park;
  lsu_req_t gen_req;
  logic     miss_free;
  logic     miss_live;
  logic     miss_fault;
  logic     miss_out_valid;
  lsu_req_t miss_out_req;
  logic     miss_take;

  ncv_agu_miss #(
      .Slots    (Cfg.tlb_misses),
      .mmu_req_t(mmu_req_t),
      .mmu_rsp_t(mmu_rsp_t)
  ) u_miss (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .park_valid_i   (park),
      .park_req_i     (gen_req),
      .park_vaddr_i   (gen_vaddr),
      .free_o         (miss_free),
      .live_o         (miss_live),
      .fault_o        (miss_fault),
      .out_valid_o    (miss_out_valid),
      .out_req_o      (miss_out_req),
      .out_take_i     (miss_take),
      .drop_i         (flush_cur),
      .mmu_req_valid_o(mmu_req_valid_o),
      .mmu_req_ready_i(mmu_req_ready_i),
      .mmu_req_o      (mmu_req_o),
      .mmu_rsp_valid_i(mmu_rsp_valid_i),
      .mmu_rsp_i      (mmu_rsp_i),
      .tlb_flush_i    (tlb_flush_i),
      .fill_valid_o   (fill_valid),
      .fill_vpn_o     (fill_vpn),
      .fill_ppn_o     (fill_ppn),
      .fill_size_o    (fill_size),
      .fill_perm_r_o  (fill_perm_r),
      .fill_perm_w_o  (fill_perm_w)
  );

  // --------------------------------------------------------------------------
  // Burst kind
  // --------------------------------------------------------------------------

  // After a fault the remaining bursts still take their load rows to match
  // the header's row count, but only the final one is sent, as a skip
  // carrying last.
  logic fault_any;
  logic drop_only;
  logic no_xlate;
  logic to_out;
  logic need_quiet;
  logic rows_ok;
  logic out_free;
  logic out_ok;
  logic dest_ok;
  logic gen_try;
  logic hdr_ok;

  assign fault_any = fault_q || miss_fault;
  assign drop_only = !single_q && fault_any && !final_burst;
  assign poison_kind = !single_q && !fault_any && burst_live && burst_poison;
  assign no_xlate = single_q || fault_any || !burst_live || burst_poison;
  assign to_out = !drop_only && (no_xlate || tlb_hit);
  assign need_quiet = final_burst || poison_kind;
  assign rows_ok = hdr_q.is_store || single_q || (lsu_rsp_i.rows_free >= 7'(burst_beats));
  assign out_ok = out_free && !miss_out_valid;
  assign dest_ok = drop_only || (to_out ? out_ok : miss_free);

  // A strided request is generated once the walk has closed it
  assign gen_try = cur_valid_q && !gen_done_q && mask_ready_q && hdr_ok && !flush_cur
                   && (!strided_q || single_q || stride_valid);

  // The first burst and every burst behind a full output register follow
  // the channel ready of the same cycle, and so does the row allocation.
  // The memory engines must not derive that ready from the allocation.
  assign gen_fire = gen_try && rows_ok && dest_ok && !(need_quiet && miss_live);
  assign park = gen_fire && !drop_only && !to_out;

  always_comb begin
    gen_req            = '0;
    gen_req.rob_id     = hdr_q.rob_id;
    gen_req.is_store   = hdr_q.is_store;
    gen_req.paddr      = {tlb_ppn, gen_vaddr[PageOffsetW-1:0]};
    gen_req.beats_m1   = 2'(burst_beats - 3'd1);
    gen_req.reg_offset = reg_offset;
    gen_req.row        = hdr_q.is_store ? '0 : lsu_rsp_i.row_tail;
    gen_req.fault_elem = strided_q ? stride_low_elem : elem_low;
    gen_req.last       = final_burst;
    gen_req.elem_first = strided_q ? stride_first : '0;
    gen_req.upper      = strided_q && stride_upper;
    if (single_q) begin
      gen_req.paddr      = '0;
      gen_req.beats_m1   = '0;
      gen_req.reg_offset = '0;
      gen_req.fault      = unsupported_q;
      gen_req.cause      = unsupported_q ? CauseIllegalInsn : CauseNone;
      gen_req.fault_elem = hdr_q.vstart;
      gen_req.skip       = !unsupported_q;
    end else if (fault_any || !burst_live) begin
      gen_req.paddr = '0;
      gen_req.skip  = 1'b1;
    end else if (burst_poison) begin
      gen_req.paddr = '0;
      gen_req.fault = 1'b1;
      gen_req.cause = CauseHwError;
    end
  end

  assign row_alloc_valid_o = gen_fire && !hdr_q.is_store && !single_q;
  assign row_alloc_count_o = burst_beats;

  // ==========================================================================
  // Channel
  // ==========================================================================

  logic      out_valid_q;
  lsu_req_t  out_q;
  logic      out_flushed;
  logic      out_load;
  lsu_req_t  out_d;
  logic      hdr_show;
  lsu_insn_t hdr;

  // The header is driven straight from the current instruction, so the
  // first burst is generated in the cycle it goes out and is sent in the
  // next. Holding it in the output register would add a cycle before the
  // first AR.
  assign out_flushed = out_valid_q && flush_hits(flush_i, out_q.rob_id);
  assign hdr_show    = cur_valid_q && !hdr_sent_q && mask_ready_q && !out_valid_q;
  assign hdr_fire    = hdr_show && !flush_cur && lsu_req_ready_i;
  assign hdr_ok      = hdr_sent_q || hdr_fire;
  assign out_free    = !out_valid_q || lsu_req_ready_i || out_flushed;

  assign miss_take   = miss_out_valid && out_free && !flush_cur;
  assign out_load    = miss_take || (gen_fire && to_out);
  assign out_d       = miss_take ? miss_out_req : gen_req;
  assign last_load   = out_load && out_d.last;
  assign fault_load  = out_load && out_d.fault;

  always_comb begin
    hdr             = hdr_q;
    hdr.first_row   = hdr_q.is_store ? '0 : lsu_rsp_i.row_tail;
    hdr.mask        = (hdr_q.masked && !single_q) ? mask_q : '1;
    hdr.mask_poison = hdr_q.masked && !single_q && (|word_poison_q);
  end

  assign lsu_req_valid_o = (out_valid_q && !out_flushed) || (hdr_show && !flush_cur);

  always_comb begin
    lsu_req_o         = '0;
    lsu_req_o.is_insn = !out_valid_q;
    lsu_req_o.insn    = hdr;
    lsu_req_o.req     = out_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (out_flushed || lsu_req_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= out_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */

  initial begin
    assert (Cfg == NcvCfg)
    else $fatal(1, "ncv_agu supports the default configuration only");
  end

  logic    chan_open_q;
  rob_id_t chan_rob_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_open_q <= 1'b0;
      chan_rob_q  <= '0;
    end else begin
      if (chan_open_q && flush_hits(flush_i, chan_rob_q)) chan_open_q <= 1'b0;
      if (lsu_req_valid_o && lsu_req_ready_i) begin
        if (lsu_req_o.is_insn) begin
          chan_open_q <= 1'b1;
          chan_rob_q  <= lsu_req_o.insn.rob_id;
        end else if (lsu_req_o.req.last) begin
          chan_open_q <= 1'b0;
        end
      end
    end
  end

  memory_uop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> uop.fu inside {FuLoad, FuStore});

  // Only the half named by is_insn is defined
  lsu_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_req_valid_o && !lsu_req_ready_i |=> flush_i.valid
      || (lsu_req_valid_o && $stable(
      lsu_req_o.is_insn
  ) && (lsu_req_o.is_insn ? $stable(
      lsu_req_o.insn
  ) : $stable(
      lsu_req_o.req
  ))));

  header_between_insns_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_req_valid_o && lsu_req_o.is_insn |-> !chan_open_q || flush_hits(
      flush_i, chan_rob_q
  ));

  request_inside_insn_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_req_valid_o && !lsu_req_o.is_insn |-> chan_open_q && (lsu_req_o.req.rob_id == chan_rob_q));

  row_alloc_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_alloc_valid_o |-> (row_alloc_count_o inside {[3'd1 : 3'(BurstBeats)]})
                          && (lsu_rsp_i.rows_free >= (LdRowW + 1)'(row_alloc_count_o)));

  burst_in_block_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gen_fire && !single_q |-> (32'(vaddr_q[6:5]) + 32'(burst_beats)) <= BurstBeats);

  window_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> hdr_in.row_count <= 7'(MaxWinBeats));

  live_burst_has_element_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gen_fire && !single_q && !strided_q && !fault_any && burst_live |-> elem_found);

  mask_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_take |-> rd_rsp_valid_i);

  single_out_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(miss_take && gen_fire && to_out));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

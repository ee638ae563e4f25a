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
    // Of the source groups only the index group is read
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
  logic                  strided_in;
  logic                  indexed_in;
  logic                  unit_in;
  logic                  segment_in;
  logic      [      3:0] fields_in;
  seg_size_t             size_in;
  logic                  empty_in;
  logic                  stride_small_in;
  logic                  share_in;
  logic      [ Vlen-1:0] window_in;
  lsu_insn_t             hdr_in;

  assign uop         = uop_i.uop;
  assign uop_ready_o = !cur_valid_q;
  assign accept      = uop_valid_i && uop_ready_o;
  assign is_store_in = (uop.fu == FuStore);

  // Byte window relative to the aligned base
  always_comb begin
    segment_in    = (uop.mem.nf != '0) && (uop.mem.kind != UnitWhole);
    fields_in     = segment_in ? 4'(uop.mem.nf) + 4'd1 : 4'd1;
    size_in       = seg_size_t'(fields_in) << uop.vd.eew;
    start_byte    = (ByteW'(uop.vstart) << uop.vd.eew) * ByteW'(fields_in);
    end_byte      = (ByteW'(uop.vl) << uop.vd.eew) * ByteW'(fields_in);
    first_pos     = ByteW'(uop.scalar[4:0]) + start_byte;
    end_pos       = ByteW'(uop.scalar[4:0]) + end_byte;
    first_beat_in = first_pos[ByteW-1:5];
    end_beat_in   = end_pos[ByteW-1:5] + (ByteW - 5)'(end_pos[4:0] != '0);
    strided_in    = (uop.mem.mop == MopStrided);
    indexed_in    = (uop.mem.mop inside {MopIdxUnord, MopIdxOrd});
    empty_in      = (end_pos <= first_pos);
    unit_in       = (uop.mem.mop == MopUnit);
  end

  // Strided elements share a request only when their bytes cannot overlap,
  // or when rs2 = x0, where the V specification allows fewer accesses than
  // active elements. The header carries seven stride bits, so the memory
  // engines can follow a shared request only while the stride is small.
  always_comb begin
    stride_small_in = ($signed(uop.scalar2) >= -64'sd64) && ($signed(uop.scalar2) < 64'sd64);
    share_in = uop.mem.stride_x0 || ($signed(uop.scalar2) >= $signed(xlen_t'(size_in))) ||
        ($signed(uop.scalar2) <= -$signed(xlen_t'(size_in)));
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
    hdr_in.stride_small = stride_small_in && share_in;
    if (unit_in && !empty_in) begin
      hdr_in.first_beat = 6'(first_beat_in);
      hdr_in.row_count  = 7'(end_beat_in - first_beat_in);
    end
  end

  // ==========================================================================
  // Current instruction
  // ==========================================================================

  lsu_insn_t       hdr_q;
  logic            single_q;
  logic            segment_q;
  logic            strided_q;
  logic            indexed_q;
  logic            ordered_q;
  logic            element_q;
  preg_t           v0_preg_q;
  logic            hdr_sent_q;
  logic            gen_done_q;
  logic            fault_q;
  logic            note_sent_q;
  logic            resume_q;

  logic            flush_cur;
  logic            last_load;
  logic            fault_load;
  logic            gen_fire;
  logic            hdr_fire;
  logic      [2:0] burst_beats;
  logic            final_burst;
  logic            poison_kind;
  logic            run_note;
  logic            note_fire;
  logic            run_split;

  assign flush_cur = cur_valid_q && flush_hits(flush_i, hdr_q.rob_id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      hdr_sent_q  <= 1'b0;
      gen_done_q  <= 1'b0;
      fault_q     <= 1'b0;
      note_sent_q <= 1'b0;
      resume_q    <= 1'b0;
    end else if (accept) begin
      cur_valid_q <= !flush_hits(flush_i, uop_i.rob_id);
      hdr_sent_q  <= 1'b0;
      gen_done_q  <= 1'b0;
      fault_q     <= 1'b0;
      note_sent_q <= 1'b0;
      resume_q    <= (uop.vstart != '0);
    end else begin
      resume_q <= 1'b0;
      if (last_load || flush_cur) cur_valid_q <= 1'b0;
      if (hdr_fire) hdr_sent_q <= 1'b1;
      if (gen_fire && final_burst && !run_note) gen_done_q <= 1'b1;
      if (note_fire) note_sent_q <= 1'b1;
      if (gen_fire && note_sent_q) note_sent_q <= 1'b0;
      // A note with a body to follow leaves the walk open, although the
      // channel reports it as a fault
      if ((fault_load && !note_fire) || (gen_fire && poison_kind && !(run_note && run_split))
          || (gen_fire && note_sent_q)) begin
        fault_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      hdr_q     <= hdr_in;
      single_q  <= empty_in;
      segment_q <= unit_in && segment_in;
      strided_q <= strided_in;
      indexed_q <= indexed_in;
      ordered_q <= indexed_in && (uop.mem.mop == MopIdxOrd);
      element_q <= strided_in || indexed_in;
      v0_preg_q <= uop_i.v0_preg;
    end
  end

  // ==========================================================================
  // Mask read and activity
  // ==========================================================================

  logic                          mask_rd_valid;
  logic                          index_rd_valid;
  vrf_rd_req_t                   mask_rd_req;
  vrf_rd_req_t                   index_rd_req;
  logic                          mask_ready;
  logic        [       Vlen-1:0] mask_bits;
  logic        [  MaskWords-1:0] word_poison;
  logic        [  MaskWords-1:0] word_live_poison;
  logic        [       Vlen-1:0] elem_live;
  logic        [       Vlen-1:0] elem_poison;
  logic        [MaxWinBeats-1:0] beat_live;
  logic        [MaxWinBeats-1:0] beat_poison;

  ncv_agu_mask #(
      .WinBeats(MaxWinBeats)
  ) u_mask (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (accept),
      .masked_i          (uop.masked && !empty_in),
      .window_i          (window_in),
      .stop_i            (flush_cur),
      .read_i            (cur_valid_q && hdr_q.masked && !single_q),
      .v0_preg_i         (v0_preg_q),
      .eew_i             (hdr_q.eew),
      .base_offset_i     (hdr_q.base_offset),
      .rd_valid_o        (mask_rd_valid),
      .rd_req_o          (mask_rd_req),
      .rd_gnt_i          (rd_gnt_i),
      .rd_rsp_valid_i    (rd_rsp_valid_i),
      .rd_rsp_i          (rd_rsp_i),
      .ready_o           (mask_ready),
      .mask_o            (mask_bits),
      .word_poison_o     (word_poison),
      .word_live_poison_o(word_live_poison),
      .live_o            (elem_live),
      .poison_o          (elem_poison),
      .beat_live_o       (beat_live),
      .beat_poison_o     (beat_poison)
  );

  // The two mask beats go first, then the index beats
  assign rd_valid_o = mask_rd_valid || index_rd_valid;
  assign rd_req_o   = mask_rd_valid ? mask_rd_req : index_rd_req;

  // ==========================================================================
  // Burst generation
  // ==========================================================================

  logic        [    VaddrW-1:0] gen_vaddr;
  logic                         stride_valid;
  logic                         stride_take;
  logic        [    VaddrW-1:0] stride_vaddr;
  logic                         stride_live;
  logic                         stride_poison;
  elem_idx_t                    stride_low_elem;
  elem_idx_t                    stride_first;
  logic        [           1:0] stride_piece;
  logic        [           4:0] stride_offset;
  logic                         stride_final;
  logic                         index_valid;
  logic                         index_take;
  logic        [    VaddrW-1:0] index_vaddr;
  logic                         index_live;
  logic                         index_poison;
  elem_idx_t                    index_elem;
  logic        [           1:0] index_piece;
  logic        [           4:0] index_offset;
  logic                         index_shared;
  logic                         index_final;
  logic                         walk_valid;
  logic        [    VaddrW-1:0] walk_vaddr;
  logic                         walk_live;
  logic                         walk_poison;
  elem_idx_t                    walk_low;
  elem_idx_t                    walk_first;
  logic        [           1:0] walk_piece;
  logic        [           4:0] walk_offset;
  logic                         walk_final;
  logic                         shared;
  logic                         fault_any;
  logic        [    VaddrW-1:0] run_vaddr;
  logic                         run_final;
  logic                         run_live;
  logic                         run_poison;
  logic                         range_valid;
  logic                         burst_live;
  logic                         burst_poison;
  logic signed [RegOffsetW-1:0] reg_offset;
  logic                         elem_found;
  elem_idx_t                    elem_low;
  elem_idx_t                    poison_elem;
  elem_idx_t                    run_fault_elem;
  logic        [           2:0] body_beats;

  // Strided and indexed walks
  assign walk_valid = indexed_q ? index_valid : stride_valid;
  assign walk_vaddr = indexed_q ? index_vaddr : stride_vaddr;
  assign walk_live = indexed_q ? index_live : stride_live;
  assign walk_poison = indexed_q ? index_poison : hdr_q.masked && stride_poison;
  assign walk_low = indexed_q ? index_elem : stride_low_elem;
  assign walk_first = indexed_q ? index_elem : stride_first;
  assign walk_piece = indexed_q ? index_piece : stride_piece;
  assign walk_offset = indexed_q ? index_offset : stride_offset;
  assign walk_final = indexed_q ? index_final : stride_final;
  // Only gathers share reads. A scatter piece keeps its own address.
  assign shared = indexed_q && index_shared && !hdr_q.is_store;

  // --------------------------------------------------------------------------
  // Unit-stride walk
  // --------------------------------------------------------------------------

  ncv_agu_run #(
      .WinBeats(MaxWinBeats)
  ) u_run (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (accept),
      .base_i       ({uop.scalar[VaddrW-1:5], 5'd0}),
      .first_beat_i (VbeatW'(first_beat_in)),
      .row_count_i  (hdr_in.row_count),
      .nf_i         (uop.mem.nf),
      .start_eew_i  (uop.vd.eew),
      .size_i       (size_in),
      .busy_i       (cur_valid_q),
      .resume_i     (resume_q),
      .single_i     (single_q),
      .element_i    (element_q),
      .segment_i    (segment_q),
      .masked_i     (hdr_q.masked),
      .eew_i        (hdr_q.eew),
      .base_offset_i(hdr_q.base_offset),
      .vstart_i     (hdr_q.vstart),
      .take_i       (gen_fire && !run_note),
      .note_i       (note_fire),
      .live_i       (elem_live),
      .poison_i     (elem_poison),
      .word_poison_i(word_live_poison),
      .beat_live_i  (beat_live),
      .beat_poison_i(beat_poison),
      .vaddr_o      (run_vaddr),
      .beats_o      (burst_beats),
      .final_o      (run_final),
      .reg_offset_o (reg_offset),
      .live_o       (run_live),
      .poison_o     (run_poison),
      .range_valid_o(range_valid),
      .found_o      (elem_found),
      .low_o        (elem_low),
      .poison_elem_o(poison_elem),
      .split_o      (run_split),
      .body_beats_o (body_beats)
  );

  assign final_burst  = single_q || (element_q ? walk_final : run_final);
  assign burst_live   = element_q ? walk_live : run_live;
  assign burst_poison = element_q ? walk_poison : run_poison && !note_sent_q;
  assign gen_vaddr    = element_q ? walk_vaddr : run_vaddr;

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
      .size_i      (size_in),
      .share_i     (share_in && stride_small_in),
      .mask_ready_i(mask_ready),
      .live_i      (elem_live),
      .poison_i    (elem_poison),
      .req_valid_o (stride_valid),
      .req_take_i  (stride_take),
      .req_vaddr_o (stride_vaddr),
      .req_live_o  (stride_live),
      .req_poison_o(stride_poison),
      .req_low_o   (stride_low_elem),
      .req_first_o (stride_first),
      .req_piece_o (stride_piece),
      .req_offset_o(stride_offset),
      .req_final_o (stride_final)
  );

  assign stride_take = gen_fire && strided_q && !single_q;

  // --------------------------------------------------------------------------
  // Indexed walk
  // --------------------------------------------------------------------------

  ncv_agu_index u_index (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (accept && indexed_in && !empty_in && !flush_hits(flush_i, uop_i.rob_id)),
      .stop_i        (flush_cur),
      .finish_i      (fault_any),
      .base_i        (uop.scalar),
      .vstart_i      (uop.vstart),
      .vl_i          (uop.vl),
      .size_i        (size_in),
      .index_eew_i   (uop.vs2.eew),
      .index_preg_i  (uop_i.vs2_preg),
      .rd_enable_i   (!mask_rd_valid),
      .rd_valid_o    (index_rd_valid),
      .rd_req_o      (index_rd_req),
      .rd_gnt_i      (rd_gnt_i),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .mask_ready_i  (mask_ready),
      .live_i        (elem_live),
      .poison_i      (hdr_q.masked ? elem_poison : '0),
      .req_valid_o   (index_valid),
      .req_take_i    (index_take),
      .req_vaddr_o   (index_vaddr),
      .req_live_o    (index_live),
      .req_poison_o  (index_poison),
      .req_elem_o    (index_elem),
      .req_piece_o   (index_piece),
      .req_offset_o  (index_offset),
      .req_shared_o  (index_shared),
      .req_final_o   (index_final)
  );

  assign index_take = gen_fire && indexed_q && !single_q;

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
  // carrying last. Indexed pieces take a row only for a read of their own,
  // and an indexed walk ends with the first piece after a fault.
  //
  // A unit-stride burst with a poisoned mask bit goes first as a fault note,
  // which takes no rows and is never last. The walk then offers the burst
  // again: as its body when clean active elements lie below the fault, and
  // otherwise as a drop. The note comes first, so the memory engines know
  // the fault before any row of the body is read out.
  logic              takes_row;
  logic [LdRowW-1:0] shared_row_q;
  logic              drop_only;
  logic              no_xlate;
  logic              to_out;
  logic              need_quiet;
  logic              rows_ok;
  logic              out_free;
  logic              out_ok;
  logic              dest_ok;
  logic              gen_try;
  logic              hdr_ok;
  logic [       2:0] req_beats;

  assign fault_any = fault_q || miss_fault;
  assign drop_only = !single_q && fault_any && !final_burst;
  assign poison_kind = !single_q && !fault_any && burst_live && burst_poison;
  assign run_note = poison_kind && !element_q;
  assign note_fire = gen_fire && run_note;
  assign no_xlate = single_q || fault_any || !burst_live || burst_poison || shared;
  assign to_out = !drop_only && (no_xlate || tlb_hit);
  // An ordered piece waits until no lower piece is parked
  assign need_quiet = final_burst || poison_kind || ordered_q;
  assign takes_row = !indexed_q || (!fault_any && burst_live && !shared);
  assign rows_ok = hdr_q.is_store || single_q || !takes_row
                   || (lsu_rsp_i.rows_free >= 7'(burst_beats));
  assign out_ok = out_free && !miss_out_valid;
  assign dest_ok = drop_only || (to_out ? out_ok : miss_free);

  // A strided request is generated once the walk has closed it
  assign gen_try = cur_valid_q && !gen_done_q && mask_ready && hdr_ok && !flush_cur
                   && !resume_q && (!element_q || single_q || walk_valid)
                   && (!segment_q || !hdr_q.masked || range_valid);

  // The first burst and every burst behind a full output register follow
  // the channel ready of the same cycle, and so does the row allocation.
  // The memory engines must not derive that ready from the allocation.
  assign gen_fire = gen_try && rows_ok && dest_ok && !(need_quiet && miss_live);
  assign park = gen_fire && !drop_only && !to_out;

  // A body sends the beats below its fault and takes the rows of the burst
  assign req_beats = note_sent_q ? body_beats : burst_beats;
  assign run_fault_elem = (run_note && run_split) ? poison_elem : elem_low;

  always_comb begin
    gen_req            = '0;
    gen_req.rob_id     = hdr_q.rob_id;
    gen_req.is_store   = hdr_q.is_store;
    gen_req.paddr      = {tlb_ppn, gen_vaddr[PageOffsetW-1:5], 5'd0};
    gen_req.beats_m1   = 2'(req_beats - 3'd1);
    gen_req.reg_offset = reg_offset;
    gen_req.row        = hdr_q.is_store ? '0 : (shared ? shared_row_q : lsu_rsp_i.row_tail);
    gen_req.fault_elem = element_q ? walk_low : run_fault_elem;
    gen_req.last       = final_burst && !run_note;
    gen_req.elem_first = element_q ? walk_first : '0;
    gen_req.upper      = element_q && (walk_piece != '0);
    gen_req.piece      = element_q ? walk_piece : '0;
    gen_req.offset     = element_q ? walk_offset : '0;
    gen_req.shared     = shared;
    if (single_q) begin
      gen_req.paddr      = '0;
      gen_req.beats_m1   = '0;
      gen_req.reg_offset = '0;
      gen_req.fault_elem = hdr_q.vstart;
      gen_req.skip       = 1'b1;
    end else if (fault_any || !burst_live) begin
      gen_req.paddr  = '0;
      gen_req.skip   = 1'b1;
      gen_req.shared = 1'b0;
    end else if (burst_poison) begin
      gen_req.paddr = '0;
      gen_req.fault = 1'b1;
      gen_req.cause = CauseHwError;
    end else if (shared) begin
      gen_req.paddr = '0;
    end
  end

  assign row_alloc_valid_o = gen_fire && !hdr_q.is_store && !single_q && takes_row && !run_note;
  assign row_alloc_count_o = burst_beats;

  always_ff @(posedge clk_i) begin
    if (row_alloc_valid_o) begin
      shared_row_q <= lsu_rsp_i.row_tail;
    end
  end

  // ==========================================================================
  // Channel
  // ==========================================================================

  lsu_insn_t hdr;

  always_comb begin
    hdr             = hdr_q;
    hdr.first_row   = hdr_q.is_store ? '0 : lsu_rsp_i.row_tail;
    hdr.mask        = (hdr_q.masked && !single_q) ? mask_bits : '1;
    hdr.mask_poison = hdr_q.masked && !single_q && (|word_poison);
  end

  ncv_agu_chan u_chan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .hdr_valid_i    (cur_valid_q && !hdr_sent_q && mask_ready),
      .drop_i         (flush_cur),
      .hdr_i          (hdr),
      .hdr_fire_o     (hdr_fire),
      .free_o         (out_free),
      .gen_valid_i    (gen_fire && to_out),
      .gen_req_i      (gen_req),
      .miss_valid_i   (miss_out_valid),
      .miss_req_i     (miss_out_req),
      .miss_take_o    (miss_take),
      .load_last_o    (last_load),
      .load_fault_o   (fault_load),
      .lsu_req_valid_o(lsu_req_valid_o),
      .lsu_req_ready_i(lsu_req_ready_i),
      .lsu_req_o      (lsu_req_o)
  );

  assign hdr_ok = hdr_sent_q || hdr_fire;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */

  // The TLB sizes follow Cfg, and the other fields size the shared types. The
  // round-robin victim wraps at a power of two, and the MMU slot field is
  // one bit wide.
  initial begin
    ncv_cfg_t shared_cfg;
    shared_cfg             = Cfg;
    shared_cfg.tlb_entries = NcvCfg.tlb_entries;
    shared_cfg.tlb_misses  = NcvCfg.tlb_misses;
    assert (shared_cfg == NcvCfg)
    else $fatal(1, "ncv_agu: the shared types are sized for NcvCfg");
    assert (Cfg.tlb_entries >= 2 && (Cfg.tlb_entries & (Cfg.tlb_entries - 1)) == 0 &&
            Cfg.tlb_misses inside {1, 2})
    else $fatal(1, "ncv_agu: TLB entries must be a power of two and misses one or two");
  end

  memory_uop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> uop.fu inside {FuLoad, FuStore});

  row_alloc_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_alloc_valid_o |-> (row_alloc_count_o inside {[3'd1 : 3'(BurstBeats)]})
                          && (lsu_rsp_i.rows_free >= (LdRowW + 1)'(row_alloc_count_o)));

  window_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> hdr_in.row_count <= 7'(MaxWinBeats));

  live_burst_has_element_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gen_fire && !single_q && !element_q && !fault_any && burst_live |-> elem_found);

  // A note with a body faults above a clean active element, and the body
  // keeps at least one beat of its burst
  note_above_clean_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    note_fire && run_split |-> poison_elem > elem_low);

  body_in_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gen_fire && note_sent_q && !fault_any |-> body_beats inside {[3'd1 : burst_beats]});

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

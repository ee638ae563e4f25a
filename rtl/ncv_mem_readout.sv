// ============================================================================
// ncv_mem_readout.sv
// Load table, old destination reads and in-order read-out
// ============================================================================

module ncv_mem_readout
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
  import ncv_mem_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Load headers and requests taken from the channel. Only the fault
    // and last fields of a request are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      hdr_valid_i,
    output logic      hdr_ready_o,
    input  lsu_insn_t hdr_i,
    input  logic      req_valid_i,
    input  lsu_req_t  req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      req_hold_o,

    // Row ring
    input  logic           alloc_valid_i,
    input  logic     [2:0] alloc_count_i,
    output lsu_rsp_t       lsu_rsp_o,

    input logic [LdRows-1:0] row_pend_i,
    input logic [LdRows-1:0] row_fill_i,
    input logic [LdRows-1:0] row_err_i,

    // Load buffer read
    output logic                        buf_rd_en_o,
    output logic [LdRowW-1:0]           buf_rd_row_o,
    input  logic [       1:0][BufW-1:0] buf_rd_data_i,

    // VRF
    output logic        rd_valid_o,
    output vrf_rd_req_t rd_req_o,
    input  logic        rd_gnt_i,
    input  logic        rd_rsp_valid_i,
    input  vrf_rd_rsp_t rd_rsp_i,
    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output vrf_wr_req_t wr_o,

    output logic    status_valid_o,
    output status_t status_o,

    input flush_t flush_i,

    output ras_event_t event_o
);

  localparam int unsigned RowCntW = LdRowW + 1;

  typedef logic [LdSlotW-1:0] slot_t;
  typedef logic [LdSlotW:0] slot_cnt_t;
  typedef logic [MaskSlotW:0] mask_ptr_t;

  typedef struct packed {
    rob_id_t              rob_id;
    unit_kind_e           kind;
    eew_e                 eew;
    vl_t                  vl;
    elem_idx_t            vstart;
    logic                 masked;
    logic                 vta;
    logic                 vma;
    logic                 vd_read;
    logic [3:0]           nregs;
    preg_t [MaxGroup-1:0] vd_preg;
    preg_t [MaxGroup-1:0] vd_old_preg;
    logic [4:0]           base_offset;
    logic [LdRowW-1:0]    first_row;
    logic [5:0]           first_beat;
    logic [6:0]           row_count;
    logic                 strided;
    logic                 indexed;
    logic [6:0]           stride_low;
    logic                 stride_small;
    mask_ptr_t            mask_ptr;
  } ld_info_t;

  // ==========================================================================
  // Load table
  // ==========================================================================

  ld_info_t  [LdSlots-1:0] info_q;
  logic      [   Vlen-1:0] mask_q       [MaskSlots];
  mask_ptr_t               mask_head_q;
  mask_ptr_t               mask_tail_q;
  logic                    mask_room;
  logic                    hdr_take;
  logic      [LdSlots-1:0] last_seen_q;
  logic      [        6:0] rows_q       [  LdSlots];
  ld_fault_t [LdSlots-1:0] chan_fault_q;
  slot_t                   head_q;
  slot_cnt_t               count_q;
  slot_cnt_t               count_d;
  slot_t                   cur_slot;
  logic                    head_pop;

  // A masked load also needs a mask slot
  assign mask_room   = mask_tail_q - mask_head_q != mask_ptr_t'(MaskSlots);
  assign hdr_ready_o = count_q != slot_cnt_t'(LdSlots) && (!hdr_i.masked || mask_room);
  assign hdr_take    = hdr_valid_i && hdr_ready_o;
  assign cur_slot    = head_q + slot_t'(count_q) - slot_t'(1);

  // Rows taken per load, modulo 128. A load's first rows can be taken in
  // the cycle its header is accepted.
  slot_t alloc_slot;

  assign alloc_slot = (hdr_valid_i && hdr_ready_o) ? head_q + slot_t'(count_q) : cur_slot;

  always_ff @(posedge clk_i) begin
    if (hdr_valid_i && hdr_ready_o) begin
      rows_q[head_q+slot_t'(count_q)] <= '0;
    end
    if (alloc_valid_i) begin
      rows_q[alloc_slot] <= ((hdr_valid_i && hdr_ready_o) ? 7'd0 : rows_q[alloc_slot])
                            + 7'(alloc_count_i);
    end
  end

  // Oldest flushed slot. Flushes hit a suffix in program order.
  slot_cnt_t flush_rel;

  always_comb begin
    flush_rel = count_q;
    for (int i = LdSlots - 1; i >= 0; i--) begin
      if (slot_cnt_t'(i) < count_q && flush_hits(flush_i, info_q[head_q+slot_t'(i)].rob_id)) begin
        flush_rel = slot_cnt_t'(i);
      end
    end
  end

  logic load_flush;
  logic head_flush;

  assign load_flush = flush_rel != count_q;
  assign head_flush = load_flush && flush_rel == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      count_q      <= '0;
      last_seen_q  <= '0;
      chan_fault_q <= '0;
    end else begin
      head_q  <= head_q + slot_t'(head_pop);
      count_q <= count_d;
      if (hdr_valid_i && hdr_ready_o) begin
        last_seen_q[head_q+slot_t'(count_q)]  <= 1'b0;
        chan_fault_q[head_q+slot_t'(count_q)] <= '0;
      end
      if (req_valid_i) begin
        if (req_i.last) begin
          last_seen_q[cur_slot] <= 1'b1;
        end
        if (req_i.fault && (!chan_fault_q[cur_slot].valid
                            || vl_t'(req_i.fault_elem) < chan_fault_q[cur_slot].elem)) begin
          chan_fault_q[cur_slot] <= '{
              valid: 1'b1,
              cause: req_i.cause,
              elem: vl_t'(req_i.fault_elem)
          };
        end
      end
    end
  end

  always_comb begin
    count_d = count_q - slot_cnt_t'(head_pop);
    if (hdr_valid_i && hdr_ready_o) begin
      count_d = count_d + slot_cnt_t'(1);
    end
    if (load_flush) begin
      count_d = flush_rel - slot_cnt_t'(head_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_valid_i && hdr_ready_o) begin
      info_q[head_q+slot_t'(count_q)] <= '{
          rob_id: hdr_i.rob_id,
          kind: hdr_i.kind,
          eew: hdr_i.eew,
          vl: hdr_i.vl,
          vstart: hdr_i.vstart,
          masked: hdr_i.masked,
          vta: hdr_i.vta,
          vma: hdr_i.vma,
          vd_read: hdr_i.vd_read,
          nregs: hdr_i.nregs,
          vd_preg: hdr_i.vd_preg,
          vd_old_preg: hdr_i.vd_old_preg,
          base_offset: hdr_i.base_offset,
          first_row: hdr_i.first_row,
          first_beat: hdr_i.first_beat,
          row_count: hdr_i.row_count,
          strided: hdr_i.mop == MopStrided,
          indexed: hdr_i.mop inside {MopIdxUnord, MopIdxOrd},
          stride_low: hdr_i.stride_low,
          stride_small: hdr_i.stride_small,
          mask_ptr: mask_tail_q
      };
    end
    if (hdr_take && hdr_i.masked) begin
      mask_q[mask_tail_q[MaskSlotW-1:0]] <= hdr_i.mask;
    end
  end

  // ==========================================================================
  // Gather element table owner
  // ==========================================================================

  // Gathers share one element table, so the pieces of a gather wait on the
  // channel while an older gather is still in the load table. The table is
  // cleared when its gather leaves or is flushed.
  logic older_indexed;
  logic kept_indexed;
  logic record_clear;

  always_comb begin
    older_indexed = 1'b0;
    kept_indexed  = 1'b0;
    for (int i = 0; i < LdSlots; i++) begin
      if (slot_cnt_t'(i + 1) < count_q && info_q[head_q+slot_t'(i)].indexed) begin
        older_indexed = 1'b1;
      end
      if (slot_cnt_t'(i) < flush_rel && info_q[head_q+slot_t'(i)].indexed) begin
        kept_indexed = 1'b1;
      end
    end
  end

  assign req_hold_o   = count_q != '0 && info_q[cur_slot].indexed && older_indexed;
  assign record_clear = (head_pop && info_q[head_q].indexed) || (load_flush && !kept_indexed);

  // ==========================================================================
  // Old destination reads
  // ==========================================================================

  // The reader uses a few fields of its load, and its offset reaches the
  // table depth, whose top bit drops in the slot index
  /* verilator lint_off UNUSEDSIGNAL */
  slot_cnt_t old_rel;
  ld_info_t  old_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      old_ready;
  logic      old_pop;
  old_beat_t old_head;

  assign old_info = info_q[head_q+slot_t'(old_rel)];

  ncv_mem_ldold u_old (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .count_i       (count_q),
      .head_pop_i    (head_pop),
      .load_flush_i  (load_flush),
      .flush_rel_i   (flush_rel),
      .flush_i       (flush_i),
      .rel_o         (old_rel),
      .rob_id_i      (old_info.rob_id),
      .vd_read_i     (old_info.vd_read),
      .nregs_i       (old_info.nregs),
      .vd_old_preg_i (old_info.vd_old_preg),
      .rd_valid_o    (rd_valid_o),
      .rd_req_o      (rd_req_o),
      .rd_gnt_i      (rd_gnt_i),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .pop_i         (old_pop),
      .ready_o       (old_ready),
      .head_o        (old_head)
  );

  // ==========================================================================
  // Read-out select
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  ld_info_t                   info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       walked;
  logic        [    Vlen-1:0] head_mask;
  logic        [BeatIdxW-1:0] ro_k_q;
  ld_fault_t                  ro_fault_q;
  logic        [         6:0] ro_freed_q;
  logic                       ro_last;
  logic signed [         7:0] rel0;
  logic signed [         7:0] rel1;
  logic                       in0;
  logic                       in1;
  logic                       need0;
  logic                       need1;
  logic        [  LdRowW-1:0] row0;
  logic        [  LdRowW-1:0] row1;
  logic                       ready0;
  logic                       ready1;
  logic                       out_room;
  logic                       ro_go;
  logic                       beat_ready;
  logic                       g_ready;
  beat_t                      g_data;
  byte_mask_t                 g_poison;
  byte_mask_t                 g_err;
  logic        [         6:0] g_passed;

  assign info      = info_q[head_q];
  assign walked    = info.strided || info.indexed;
  assign head_mask = info.masked ? mask_q[info.mask_ptr[MaskSlotW-1:0]] : '1;
  assign ro_last   = ro_k_q == BeatIdxW'({info.nregs, 1'b0} - 5'd1);

  // Mask slots are a ring in load order. A flush returns the tail to the
  // pointer the oldest flushed load saw at its header.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_head_q <= '0;
      mask_tail_q <= '0;
    end else begin
      mask_head_q <= mask_head_q + mask_ptr_t'(head_pop && info.masked);
      if (load_flush) begin
        mask_tail_q <= info_q[head_q+slot_t'(flush_rel)].mask_ptr;
      end else if (hdr_take && hdr_i.masked) begin
        mask_tail_q <= mask_tail_q + mask_ptr_t'(1);
      end
    end
  end

  always_comb begin
    rel0   = $signed({4'd0, ro_k_q}) - $signed({2'd0, info.first_beat});
    rel1   = rel0 + 8'sd1;
    in0    = rel0 >= 0 && rel0 < $signed({1'b0, info.row_count});
    in1    = rel1 >= 0 && rel1 < $signed({1'b0, info.row_count});
    need0  = in0 && !walked;
    need1  = in1 && !walked && info.base_offset != '0;
    row0   = info.first_row + LdRowW'(rel0);
    row1   = row0 + LdRowW'(1);
    ready0 = row_fill_i[row0] || (last_seen_q[head_q] && !row_pend_i[row0]);
    ready1 = row_fill_i[row1] || (last_seen_q[head_q] && !row_pend_i[row1]);
  end

  // A strided beat waits for its assembly, and its last beat for the last
  // request, after which every row of the load is taken
  assign beat_ready = walked ? g_ready && (!ro_last || last_seen_q[head_q])
                                   : (!need0 || ready0) && (!need1 || ready1);
  assign ro_go = count_q != '0 && !flush_hits(
      flush_i, info.rob_id
  ) && beat_ready && (!info.vd_read || old_ready) && out_room;
  assign old_pop = ro_go && info.vd_read;
  assign head_pop = ro_go && ro_last;


  // --------------------------------------------------------------------------
  // Byte selection
  // --------------------------------------------------------------------------

  // Elements at or past the lowest fault keep their old value, and an R
  // error faults the lowest active element with a byte in that row.
  ld_fault_t  prev_fault;
  ld_fault_t  beat_fault;
  byte_mask_t active;
  byte_mask_t mask_bits;
  byte_mask_t byte_err;
  byte_mask_t err_hit;
  byte_mask_t sel_load;
  byte_mask_t sel_ones;
  vl_t        elem;

  always_comb begin
    prev_fault = ro_fault_q;
    if (chan_fault_q[head_q].valid
        && (!prev_fault.valid || chan_fault_q[head_q].elem < prev_fault.elem)) begin
      prev_fault = chan_fault_q[head_q];
    end

    active    = beat_active(ro_k_q, info.eew, vl_t'(info.vstart), info.vl, info.masked, head_mask);
    mask_bits = beat_mask_bits(ro_k_q, info.eew, head_mask);
    for (int unsigned x = 0; x < BeatBytes; x++) begin
      if (walked) begin
        byte_err[x] = g_err[x];
      end else if (5'(x) < 5'(BeatBytes - info.base_offset) || info.base_offset == '0) begin
        byte_err[x] = in0 && row_err_i[row0];
      end else begin
        byte_err[x] = in1 && row_err_i[row1];
      end
    end
    err_hit = active & byte_err;

    beat_fault = prev_fault;
    for (int x = BeatBytes - 1; x >= 0; x--) begin
      if (err_hit[x]) begin
        elem = byte_elem(ro_k_q, info.eew, x);
        if (!prev_fault.valid || elem < prev_fault.elem) begin
          beat_fault = '{valid: 1'b1, cause: CauseLoadAccess, elem: elem};
        end
      end
    end

    for (int unsigned x = 0; x < BeatBytes; x++) begin
      elem        = byte_elem(ro_k_q, info.eew, x);
      sel_load[x] = 1'b0;
      sel_ones[x] = 1'b0;
      if (elem < vl_t'(info.vstart) || (beat_fault.valid && elem >= beat_fault.elem)) begin
        sel_load[x] = 1'b0;
      end else if (elem >= info.vl) begin
        sel_ones[x] = info.vta;
      end else if (info.masked && !mask_bits[x>>info.eew]) begin
        sel_ones[x] = info.vma;
      end else begin
        sel_load[x] = 1'b1;
      end
    end
  end

  // Rows the read-out has passed go back to the ring
  logic [6:0] freed_d;

  always_comb begin
    freed_d = ro_freed_q;
    if (ro_last) begin
      freed_d = rows_q[head_q];
    end else if (walked) begin
      freed_d = g_passed;
    end else if (rel1 > $signed({1'b0, info.row_count})) begin
      freed_d = info.row_count;
    end else if (rel1 > 0) begin
      freed_d = 7'(rel1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ro_k_q     <= '0;
      ro_fault_q <= '0;
      ro_freed_q <= '0;
    end else if (head_flush || head_pop) begin
      ro_k_q     <= '0;
      ro_fault_q <= '0;
      ro_freed_q <= '0;
    end else if (ro_go) begin
      ro_k_q     <= ro_k_q + BeatIdxW'(1);
      ro_fault_q <= beat_fault;
      ro_freed_q <= freed_d;
    end
  end

  // ==========================================================================
  // Row ring
  // ==========================================================================

  logic [ LdRowW-1:0] row_head_q;
  logic [RowCntW-1:0] row_used_q;
  logic [RowCntW-1:0] row_used_d;
  logic [RowCntW-1:0] row_freed;
  logic [RowCntW-1:0] older_rows;

  assign row_freed = ro_go ? RowCntW'(freed_d - ro_freed_q) : '0;

  // On a flush the tail returns to the end of the rows of the surviving
  // loads, whose rows are all allocated because the address unit works in
  // program order.
  always_comb begin
    older_rows = '0;
    for (int i = 0; i < LdSlots; i++) begin
      if (slot_cnt_t'(i) < flush_rel) begin
        older_rows = older_rows + RowCntW'(rows_q[head_q+slot_t'(i)]);
      end
    end
    row_used_d = row_used_q - row_freed;
    if (alloc_valid_i) begin
      row_used_d = row_used_d + RowCntW'(alloc_count_i);
    end
    if (head_flush) begin
      row_used_d = '0;
    end else if (load_flush) begin
      row_used_d = older_rows - RowCntW'(ro_freed_q) - row_freed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_head_q <= '0;
      row_used_q <= '0;
    end else begin
      row_head_q <= row_head_q + LdRowW'(row_freed);
      row_used_q <= row_used_d;
    end
  end

  assign lsu_rsp_o.rows_free = RowCntW'(LdRows) - row_used_q;
  assign lsu_rsp_o.row_tail  = row_head_q + LdRowW'(row_used_q);

  // ==========================================================================
  // Strided assembly
  // ==========================================================================

  ras_event_t              g_event;
  ras_event_t              wb_event;
  logic                    g_rd_en;
  logic       [LdRowW-1:0] g_rd_row;

  ncv_mem_ldgather u_gather (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (count_q != '0 && walked && !flush_hits(flush_i, info.rob_id)),
      .restart_i      (head_flush || head_pop),
      .indexed_i      (info.indexed),
      .eew_i          (info.eew),
      .vl_i           (info.vl),
      .vstart_i       (info.vstart),
      .masked_i       (info.masked),
      .mask_i         (head_mask),
      .base_offset_i  (info.base_offset),
      .stride_low_i   (info.stride_low),
      .stride_small_i (info.stride_small),
      .first_row_i    (info.first_row),
      .last_seen_i    (last_seen_q[head_q]),
      .rows_alloc_i   (rows_q[head_q]),
      .fault_valid_i  (chan_fault_q[head_q].valid),
      .fault_elem_i   (chan_fault_q[head_q].elem),
      .k_i            (ro_k_q),
      .take_i         (ro_go && walked),
      .row_pend_i     (row_pend_i),
      .row_fill_i     (row_fill_i),
      .row_err_i      (row_err_i),
      .record_valid_i (req_valid_i && info_q[cur_slot].indexed && !req_i.skip && !req_i.fault),
      .record_elem_i  (req_i.elem_first),
      .record_upper_i (req_i.upper),
      .record_row_i   (req_i.row),
      .record_offset_i(req_i.offset),
      .record_clear_i (record_clear),
      .buf_rd_en_o    (g_rd_en),
      .buf_rd_row_o   (g_rd_row),
      .buf_rd_data_i  (buf_rd_data_i),
      .ready_o        (g_ready),
      .data_o         (g_data),
      .poison_o       (g_poison),
      .err_o          (g_err),
      .passed_o       (g_passed),
      .event_o        (g_event)
  );

  // The assembly runs only while a strided load is at the head, when the
  // select reads no rows, so the buffer port and the error port are free.
  assign buf_rd_en_o  = g_rd_en || (ro_go && (need0 || need1));
  assign buf_rd_row_o = g_rd_en ? g_rd_row : row0;
  assign event_o      = wb_event.valid ? wb_event : g_event;

  // ==========================================================================
  // Merge and write
  // ==========================================================================

  ld_beat_t beat;

  always_comb begin
    beat = '{
        rob_id: info.rob_id,
        last: ro_last,
        first: ro_k_q == '0,
        k: ro_k_q,
        eew: info.eew,
        preg: info.vd_preg[ro_k_q[BeatIdxW-1:1]],
        base_offset: info.base_offset,
        low_bank: row0[0],
        fill0: need0 && row_fill_i[row0],
        fill1: need1 && row_fill_i[row1],
        count0: info.base_offset == '0 || rel0 == 8'sd0 || ro_k_q == '0,
        row0: row0,
        sel_load: sel_load,
        sel_ones: sel_ones,
        old: old_head,
        fault: beat_fault,
        kind: info.kind,
        vd_read: info.vd_read,
        gathered: walked,
        data: g_data,
        data_poison: g_poison
    };
  end

  ncv_mem_ldwb u_wb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .go_i          (ro_go),
      .beat_i        (beat),
      .room_o        (out_room),
      .buf_rd_data_i (buf_rd_data_i),
      .wr_valid_o    (wr_valid_o),
      .wr_ready_i    (wr_ready_i),
      .wr_o          (wr_o),
      .status_valid_o(status_valid_o),
      .status_o      (status_o),
      .flush_i       (flush_i),
      .event_o       (wb_event)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (LdSlots >= RobEntries)
    else $fatal(1, "load table shallower than the ROB");
  end

  a_hdr_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_valid_i |-> count_q != slot_cnt_t'(LdSlots))
  else $error("load header pushed into a full table");

  a_mask_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mask_tail_q - mask_head_q <= mask_ptr_t'(MaskSlots))
  else $error("mask slots over-allocated");

  a_req_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> count_q != '0 && req_i.rob_id == info_q[cur_slot].rob_id)
  else $error("load request without its header");

  a_rows_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_used_q <= RowCntW'(LdRows))
  else $error("load rows over-allocated");

  a_old_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      old_pop |-> old_head.rob_id == info.rob_id)
  else $error("old destination beat of another load");

  a_one_buffer_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wb_event.valid && g_event.valid))
  else $error("strided and unit-stride buffer events in one cycle");

  a_one_buffer_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(g_rd_en && ro_go && (need0 || need1)))
  else $error("strided assembly and read-out select read the buffer together");

  a_no_alloc_on_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_flush |-> !alloc_valid_i)
  else $error("rows allocated in the cycle a load is flushed");

  a_beats_per_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ro_go |-> ro_k_q < BeatIdxW'({info.nregs, 1'b0} - 5'd1) || ro_last)
  else $error("read-out past the destination group");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

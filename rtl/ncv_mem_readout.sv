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

  localparam int unsigned OldDepth = 4;
  localparam int unsigned OldPtrW = $clog2(OldDepth);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutPtrW = $clog2(OutDepth);
  localparam int unsigned RowCntW = LdRowW + 1;

  typedef logic [LdSlotW-1:0] slot_t;
  typedef logic [LdSlotW:0] slot_cnt_t;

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
  } ld_info_t;

  typedef struct packed {
    logic       valid;
    exc_cause_e cause;
    vl_t        elem;
  } fault_t;

  typedef struct packed {
    beat_t      data;
    lane_mask_t poison;
    rob_id_t    rob_id;
  } old_beat_t;

  typedef struct packed {
    vrf_wr_req_t         wr;
    logic [BeatIdxW-1:0] k;
    status_t             status;
  } out_t;

  // ==========================================================================
  // Load table
  // ==========================================================================

  ld_info_t  [LdSlots-1:0] info_q;
  logic      [   Vlen-1:0] mask_q       [LdSlots];
  logic      [LdSlots-1:0] last_seen_q;
  fault_t    [LdSlots-1:0] chan_fault_q;
  slot_t                   head_q;
  slot_cnt_t               count_q;
  slot_cnt_t               count_d;
  slot_t                   cur_slot;
  logic                    head_pop;

  assign hdr_ready_o = count_q != slot_cnt_t'(LdSlots);
  assign cur_slot    = head_q + slot_t'(count_q) - slot_t'(1);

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
          row_count: hdr_i.row_count
      };
      mask_q[head_q+slot_t'(count_q)] <= hdr_i.mask;
    end
  end

  // ==========================================================================
  // Old destination reads
  // ==========================================================================

  typedef struct packed {
    logic    valid;
    rob_id_t rob_id;
  } rd_tag_t;

  slot_cnt_t                      old_rel_q;
  logic      [      BeatIdxW-1:0] old_k_q;
  rd_tag_t   [VrfReadLatency-1:0] old_pipe_q;
  old_beat_t [      OldDepth-1:0] old_q;
  logic      [       OldPtrW-1:0] old_rd_q;
  logic      [         OldPtrW:0] old_count_q;
  logic      [         OldPtrW:0] old_count_d;
  logic      [         OldPtrW:0] old_inflight;
  /* verilator lint_off UNUSEDSIGNAL */
  ld_info_t                       old_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           old_active;
  logic                           old_last;
  logic                           old_fire;
  logic                           old_skip;
  logic                           old_push;
  logic                           old_pop;

  assign old_info   = info_q[head_q+slot_t'(old_rel_q)];
  assign old_active = old_rel_q < count_q && !flush_hits(flush_i, old_info.rob_id);
  assign old_last   = old_k_q == BeatIdxW'({old_info.nregs, 1'b0} - 5'd1);
  assign old_skip   = old_active && !old_info.vd_read;

  always_comb begin
    old_inflight = '0;
    for (int i = 0; i < VrfReadLatency; i++) begin
      old_inflight = old_inflight + (OldPtrW + 1)'(old_pipe_q[i].valid);
    end
  end

  assign rd_valid_o    = old_active && old_info.vd_read
                         && (old_count_q + old_inflight < (OldPtrW + 1)'(OldDepth));
  assign rd_req_o.preg = old_info.vd_old_preg[old_k_q[BeatIdxW-1:1]];
  assign rd_req_o.beat = old_k_q[0];
  assign old_fire = rd_valid_o && rd_gnt_i;

  // Reader position, relative to the table head. A load without an old
  // destination can leave the table before the reader has stepped over it.
  slot_cnt_t old_pop_step;

  assign old_pop_step = slot_cnt_t'(head_pop && old_rel_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_rel_q <= '0;
      old_k_q   <= '0;
    end else begin
      if (load_flush && old_rel_q >= flush_rel) begin
        old_rel_q <= flush_rel - slot_cnt_t'(head_pop);
        old_k_q   <= '0;
      end else if (head_pop && old_rel_q == '0) begin
        old_k_q <= '0;
      end else if (old_skip || (old_fire && old_last)) begin
        old_rel_q <= old_rel_q + slot_cnt_t'(1) - old_pop_step;
        old_k_q   <= '0;
      end else begin
        old_rel_q <= old_rel_q - old_pop_step;
        if (old_fire) begin
          old_k_q <= old_k_q + BeatIdxW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_pipe_q <= '0;
    end else begin
      old_pipe_q[0] <= '{valid: old_fire, rob_id: old_info.rob_id};
      for (int i = 1; i < VrfReadLatency; i++) begin
        old_pipe_q[i] <= old_pipe_q[i-1];
      end
      for (int i = 0; i < VrfReadLatency; i++) begin
        if (flush_hits(flush_i, old_pipe_q[i].rob_id)) begin
          old_pipe_q[i].valid <= 1'b0;
        end
      end
      if (flush_hits(flush_i, old_info.rob_id)) begin
        old_pipe_q[0].valid <= 1'b0;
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
    old_count_d = old_keep - (OldPtrW + 1)'(old_pop) + (OldPtrW + 1)'(old_push);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_rd_q    <= '0;
      old_count_q <= '0;
    end else begin
      old_rd_q    <= old_rd_q + OldPtrW'(old_pop);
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

  // ==========================================================================
  // Read-out select
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  ld_info_t                   info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    Vlen-1:0] head_mask;
  logic        [BeatIdxW-1:0] ro_k_q;
  fault_t                     ro_fault_q;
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
  logic        [  OutDepth:0] out_count;
  logic                       out_pop;
  logic                       s1_valid_q;

  assign info      = info_q[head_q];
  assign head_mask = mask_q[head_q];
  assign ro_last   = ro_k_q == BeatIdxW'({info.nregs, 1'b0} - 5'd1);

  always_comb begin
    rel0   = $signed({4'd0, ro_k_q}) - $signed({2'd0, info.first_beat});
    rel1   = rel0 + 8'sd1;
    in0    = rel0 >= 0 && rel0 < $signed({1'b0, info.row_count});
    in1    = rel1 >= 0 && rel1 < $signed({1'b0, info.row_count});
    need0  = in0;
    need1  = in1 && info.base_offset != '0;
    row0   = info.first_row + LdRowW'(rel0);
    row1   = row0 + LdRowW'(1);
    ready0 = row_fill_i[row0] || (last_seen_q[head_q] && !row_pend_i[row0]);
    ready1 = row_fill_i[row1] || (last_seen_q[head_q] && !row_pend_i[row1]);
  end

  assign out_room = (out_count - (OutDepth + 1)'(out_pop) + (OutDepth + 1)'(s1_valid_q))
                    < (OutDepth + 1)'(OutDepth);
  assign ro_go = count_q != '0 && !flush_hits(
      flush_i, info.rob_id
  ) && (!need0 || ready0) && (!need1 || ready1) && (!info.vd_read || old_count_q != '0) && out_room;
  assign old_pop = ro_go && info.vd_read;
  assign head_pop = ro_go && ro_last;

  assign buf_rd_en_o = ro_go && (need0 || need1);
  assign buf_rd_row_o = row0;

  // --------------------------------------------------------------------------
  // Byte selection
  // --------------------------------------------------------------------------

  // Elements at or past the lowest fault keep their old value, and an R
  // error faults the lowest active element with a byte in that row.
  fault_t     prev_fault;
  fault_t     beat_fault;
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
      if (5'(x) < 5'(BeatBytes - info.base_offset) || info.base_offset == '0) begin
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
      freed_d = info.row_count;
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
        older_rows = older_rows + RowCntW'(info_q[head_q+slot_t'(i)].row_count);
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
  // Decode and align
  // ==========================================================================

  typedef struct packed {
    rob_id_t             rob_id;
    logic                last;
    logic                first;
    logic [BeatIdxW-1:0] k;
    eew_e                eew;
    preg_t               preg;
    logic [4:0]          base_offset;
    logic                low_bank;
    logic                fill0;
    logic                fill1;
    logic                count0;
    logic [LdRowW-1:0]   row0;
    byte_mask_t          sel_load;
    byte_mask_t          sel_ones;
    old_beat_t           old;
    fault_t              fault;
    unit_kind_e          kind;
    logic                vd_read;
  } s1_t;

  s1_t s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= ro_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ro_go) begin
      s1_q <= '{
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
          old: old_q[old_rd_q],
          fault: beat_fault,
          kind: info.kind,
          vd_read: info.vd_read
      };
    end
  end

  // SECDED on the two rows
  logic [1:0][    BufW-1:0] code;
  logic [1:0][BeatBits-1:0] word_data;
  logic [1:0][NumLanes-1:0] word_ce;
  logic [1:0][NumLanes-1:0] word_ue;

  assign code[0] = buf_rd_data_i[s1_q.low_bank];
  assign code[1] = buf_rd_data_i[!s1_q.low_bank];

  for (genvar r = 0; r < 2; r++) begin : gen_row
    for (genvar w = 0; w < NumLanes; w++) begin : gen_word
      logic corrected;
      logic uncorrectable;
      logic poison;

      ncv_secded_dec u_dec (
          .code_i         (code[r][CodeW*w+:CodeW]),
          .data_o         (word_data[r][64*w+:64]),
          .corrected_o    (corrected),
          .uncorrectable_o(uncorrectable),
          .poison_o       (poison)
      );

      assign word_ce[r][w] = corrected;
      assign word_ue[r][w] = uncorrectable || poison;
    end
  end

  // Funnel shift by the base offset
  logic       [ 2*BeatBits-1:0] pair_data;
  logic       [2*BeatBytes-1:0] pair_poison;
  beat_t                        load_data;
  byte_mask_t                   load_poison;
  beat_t                        merged;
  lane_mask_t                   lane_poison;
  byte_mask_t                   poison_hit;
  vl_t                          poison_elem;
  logic                         poison_found;

  always_comb begin
    pair_data = {word_data[1], word_data[0]};
    for (int unsigned x = 0; x < 2 * BeatBytes; x++) begin
      pair_poison[x] = (x < BeatBytes) ? (s1_q.fill0 && word_ue[0][x/8])
                                       : (s1_q.fill1 && word_ue[1][(x-BeatBytes)/8]);
    end
    load_data   = BeatBits'(pair_data >> {s1_q.base_offset, 3'd0});
    load_poison = BeatBytes'(pair_poison >> s1_q.base_offset);

    lane_poison = '0;
    for (int unsigned x = 0; x < BeatBytes; x++) begin
      if (s1_q.sel_load[x]) begin
        merged[8*x+:8] = load_data[8*x+:8];
        lane_poison[x/8] |= load_poison[x];
      end else if (s1_q.sel_ones[x]) begin
        merged[8*x+:8] = 8'hff;
      end else if (s1_q.vd_read) begin
        merged[8*x+:8] = s1_q.old.data[8*x+:8];
        lane_poison[x/8] |= s1_q.old.poison[x/8];
      end else begin
        merged[8*x+:8] = 8'hff;
      end
    end

    poison_hit   = s1_q.sel_load & load_poison;
    poison_found = |poison_hit;
    poison_elem  = '0;
    for (int x = BeatBytes - 1; x >= 0; x--) begin
      if (poison_hit[x]) begin
        poison_elem = byte_elem(s1_q.k, s1_q.eew, x);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------

  fault_t  hw_q;
  fault_t  hw_d;
  status_t s1_status;

  always_comb begin
    hw_d = s1_q.first ? '0 : hw_q;
    if (poison_found && !hw_d.valid) begin
      hw_d = '{valid: 1'b1, cause: CauseHwError, elem: poison_elem};
    end

    s1_status        = '0;
    s1_status.rob_id = s1_q.rob_id;
    if (s1_q.fault.valid && s1_q.kind == UnitFaultFirst && s1_q.fault.elem != '0
        && s1_q.fault.cause != CauseHwError) begin
      s1_status.vl_trim = 1'b1;
      s1_status.trim_vl = s1_q.fault.elem;
    end else if (s1_q.fault.valid) begin
      s1_status.exc      = 1'b1;
      s1_status.cause    = s1_q.fault.cause;
      s1_status.exc_elem = elem_idx_t'(s1_q.fault.elem);
    end else if (hw_d.valid) begin
      s1_status.exc      = 1'b1;
      s1_status.cause    = CauseHwError;
      s1_status.exc_elem = elem_idx_t'(hw_d.elem);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hw_q <= '0;
    end else if (s1_valid_q) begin
      hw_q <= hw_d;
    end
  end

  // ==========================================================================
  // Write queue
  // ==========================================================================

  out_t [OutDepth-1:0] out_q;
  logic [OutDepth-1:0] out_valid_q;
  out_t [OutDepth-1:0] out_shift;
  logic [OutDepth-1:0] out_keep;
  logic [  OutDepth:0] out_slot;
  logic                s1_push;
  out_t                s1_out;

  assign s1_push = s1_valid_q && !flush_hits(flush_i, s1_q.rob_id);

  always_comb begin
    s1_out           = '0;
    s1_out.wr.preg   = s1_q.preg;
    s1_out.wr.beat   = s1_q.k[0];
    s1_out.wr.data   = merged;
    s1_out.wr.poison = lane_poison;
    s1_out.wr.rob_id = s1_q.rob_id;
    s1_out.wr.last   = s1_q.last;
    s1_out.k         = s1_q.k;
    s1_out.status    = s1_status;
  end

  assign wr_valid_o = out_valid_q[0];
  assign wr_o       = out_q[0].wr;
  assign out_pop    = wr_valid_o && wr_ready_i;

  // Pop, then drop flushed entries, then push behind the survivors
  always_comb begin
    out_count = '0;
    for (int i = 0; i < OutDepth; i++) begin
      out_count = out_count + (OutDepth + 1)'(out_valid_q[i]);
    end

    out_shift = out_q;
    out_keep  = out_valid_q;
    if (out_pop) begin
      for (int i = 0; i < OutDepth - 1; i++) begin
        out_shift[i] = out_q[i+1];
        out_keep[i]  = out_valid_q[i+1];
      end
      out_keep[OutDepth-1] = 1'b0;
    end

    out_slot = '0;
    for (int i = 0; i < OutDepth; i++) begin
      out_keep[i] = out_keep[i] && !flush_hits(flush_i, out_shift[i].wr.rob_id);
      out_slot    = out_slot + (OutDepth + 1)'(out_keep[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= out_keep;
      if (s1_push) begin
        out_valid_q[out_slot[OutPtrW-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    out_q <= out_shift;
    if (s1_push) begin
      out_q[out_slot[OutPtrW-1:0]] <= s1_out;
    end
  end

  // Status goes out the cycle after the last beat is handed to the VRF
  logic    status_valid_q;
  status_t status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_valid_q <= 1'b0;
    end else begin
      status_valid_q <= out_pop && out_q[0].wr.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_pop && out_q[0].wr.last) begin
      status_q <= out_q[0].status;
    end
  end

  assign status_valid_o = status_valid_q && !flush_hits(flush_i, status_q.rob_id);
  assign status_o       = status_q;

  // ==========================================================================
  // Load buffer errors
  // ==========================================================================

  logic [NumLanes-1:0] ce_words0;
  logic [NumLanes-1:0] ce_words1;
  logic [NumLanes-1:0] ue_words0;
  logic [NumLanes-1:0] ue_words1;
  logic [         3:0] ce_count;
  logic [         3:0] ue_count;

  // A row read by two destination beats is counted by the first of them
  always_comb begin
    ce_words0     = (s1_valid_q && s1_q.fill0 && s1_q.count0) ? word_ce[0] : '0;
    ue_words0     = (s1_valid_q && s1_q.fill0 && s1_q.count0) ? word_ue[0] : '0;
    ce_words1     = (s1_valid_q && s1_q.fill1) ? word_ce[1] : '0;
    ue_words1     = (s1_valid_q && s1_q.fill1) ? word_ue[1] : '0;
    ce_count      = 4'($countones({ce_words1, ce_words0}));
    ue_count      = 4'($countones({ue_words1, ue_words0}));

    event_o       = '0;
    event_o.count = 3'(ue_count != '0 ? ue_count : ce_count);
    if (ue_count > 4'd7 || (ue_count == '0 && ce_count > 4'd7)) begin
      event_o.count = 3'd7;
    end
    event_o.valid = ue_count != '0 || ce_count != '0;
    event_o.cls   = ue_count != '0 ? RasLdbUe : RasLdbCe;
    event_o.loc   = RasLocW'({s1_q.row0, 2'd0});
    for (int w = NumLanes - 1; w >= 0; w--) begin
      if ((ue_count != '0) ? ue_words1[w] : ce_words1[w]) begin
        event_o.loc = RasLocW'({s1_q.row0 + LdRowW'(1), 2'(w)});
      end
    end
    for (int w = NumLanes - 1; w >= 0; w--) begin
      if ((ue_count != '0) ? ue_words0[w] : ce_words0[w]) begin
        event_o.loc = RasLocW'({s1_q.row0, 2'(w)});
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_hdr_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_valid_i |-> hdr_ready_o)
  else $error("load header pushed into a full table");

  a_req_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> count_q != '0 && req_i.rob_id == info_q[cur_slot].rob_id)
  else $error("load request without its header");

  a_rows_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_used_q <= RowCntW'(LdRows))
  else $error("load rows over-allocated");

  a_old_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) old_count_q <= (OldPtrW + 1)'(OldDepth))
  else $error("old destination queue overflow");

  a_old_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      old_pop |-> old_q[old_rd_q].rob_id == info.rob_id)
  else $error("old destination beat of another load");

  a_old_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      old_pipe_q[VrfReadLatency-1].valid |-> rd_rsp_valid_i)
  else $error("VRF response missing");

  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_push |-> out_slot < (OutDepth + 1)'(OutDepth))
  else $error("read-out write queue overflow");

  a_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o && !wr_ready_i && !flush_hits(
      flush_i, wr_o.rob_id
  ) |=> wr_valid_o && $stable(
      wr_o
  ))
  else $error("load write changed while stalled");

  a_no_alloc_on_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_flush |-> !alloc_valid_i)
  else $error("rows allocated in the cycle a load is flushed");

  // Every destination beat leaves once, in order, ending with last
  logic    [BeatIdxW-1:0] beat_seen_q;
  rob_id_t                beat_rob_q;
  logic                   beat_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_seen_q <= '0;
      beat_open_q <= 1'b0;
      beat_rob_q  <= '0;
    end else begin
      if (beat_open_q && flush_hits(flush_i, beat_rob_q)) begin
        beat_seen_q <= '0;
        beat_open_q <= 1'b0;
      end
      if (out_pop) begin
        beat_seen_q <= wr_o.last ? '0 : beat_seen_q + BeatIdxW'(1);
        beat_open_q <= !wr_o.last;
        beat_rob_q  <= wr_o.rob_id;
      end
    end
  end

  a_beats_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_pop |-> out_q[0].k == beat_seen_q && (!beat_open_q || wr_o.rob_id == beat_rob_q))
  else $error("load destination beat skipped, repeated or interleaved");

  a_beats_per_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ro_go |-> ro_k_q < BeatIdxW'({info.nregs, 1'b0} - 5'd1) || ro_last)
  else $error("read-out past the destination group");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

// ============================================================================
// ncv_mem_readout.sv
// In-order load read-out, byte selection and row ring
// ============================================================================

module ncv_mem_readout
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
  import ncv_mem_pkg::*;
#(
    parameter  ncv_cfg_t    Cfg     = NcvCfg,
    localparam int unsigned Rows    = Cfg.load_beats,
    localparam int unsigned RowW    = $clog2(Rows),
    localparam int unsigned LdSlots = Cfg.rob_entries,
    localparam int unsigned LdSlotW = $clog2(LdSlots)
) (
    input logic clk_i,
    input logic rst_ni,

    // Load headers and requests taken from the channel
    input  logic      hdr_valid_i,
    output logic      hdr_ready_o,
    input  lsu_insn_t hdr_i,
    input  logic      req_valid_i,
    input  lsu_req_t  req_i,
    output logic      req_hold_o,
    output logic      skip_rows_o,

    // Row ring
    input  logic           alloc_valid_i,
    input  logic     [2:0] alloc_count_i,
    output lsu_rsp_t       lsu_rsp_o,

    input logic [Rows-1:0] row_pend_i,
    input logic [Rows-1:0] row_fill_i,
    input logic [Rows-1:0] row_err_i,
    input logic [Rows-1:0] row_skip_i,
    input logic            deliver_valid_i,
    input logic [RowW-1:0] deliver_row_i,
    input logic            deliver_err_i,

    // Load buffer read
    output logic                      buf_rd_en_o,
    output logic [RowW-1:0]           buf_rd_row_o,
    input  logic [     1:0][BufW-1:0] buf_rd_data_i,

    // Old destination beats written
    input logic [NumPhysRegs-1:0] stored0_i,
    input logic [NumPhysRegs-1:0] stored1_i,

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

  localparam int unsigned RowCntW = RowW + 1;

  // Loads in the load table, or a position relative to its head
  typedef logic [LdSlotW:0] ld_count_t;

  // ==========================================================================
  // Load table
  // ==========================================================================

  ld_count_t               count;
  // The head load's record, of which the read-out uses a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  ld_info_t                info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [   Vlen-1:0] head_mask;
  logic                    head_last_seen;
  logic      [        6:0] head_rows;
  ld_fault_t               head_fault;
  logic                    cur_indexed;
  logic                    cur_bank;
  logic      [        1:0] record_clear;
  ld_count_t               flush_rel;
  logic                    load_flush;
  logic                    head_flush;
  logic      [RowCntW-1:0] alloc_total;
  logic      [RowCntW-1:0] flush_total;
  logic                    head_pop;

  // The reader uses a few fields of its load
  /* verilator lint_off UNUSEDSIGNAL */
  ld_count_t               old_rel;
  ld_info_t                old_info;
  /* verilator lint_on UNUSEDSIGNAL */

  ncv_mem_ldtable #(
      .Cfg(Cfg)
  ) u_table (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hdr_valid_i     (hdr_valid_i),
      .hdr_ready_o     (hdr_ready_o),
      .hdr_i           (hdr_i),
      .req_valid_i     (req_valid_i),
      .req_i           (req_i),
      .req_hold_o      (req_hold_o),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_count_i   (alloc_count_i),
      .flush_i         (flush_i),
      .head_pop_i      (head_pop),
      .count_o         (count),
      .head_o          (info),
      .head_mask_o     (head_mask),
      .head_last_seen_o(head_last_seen),
      .head_rows_o     (head_rows),
      .head_fault_o    (head_fault),
      .cur_indexed_o   (cur_indexed),
      .cur_bank_o      (cur_bank),
      .record_clear_o  (record_clear),
      .skip_rows_o     (skip_rows_o),
      .old_rel_i       (old_rel),
      .old_info_o      (old_info),
      .flush_rel_o     (flush_rel),
      .load_flush_o    (load_flush),
      .head_flush_o    (head_flush),
      .alloc_total_o   (alloc_total),
      .flush_total_o   (flush_total)
  );

  // ==========================================================================
  // Old destination reads
  // ==========================================================================

  logic      old_ready;
  logic      old_pop;
  old_beat_t old_head;

  ncv_mem_ldold #(
      .Cfg(Cfg)
  ) u_old (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .count_i       (count),
      .head_pop_i    (head_pop),
      .load_flush_i  (load_flush),
      .flush_rel_i   (flush_rel),
      .flush_i       (flush_i),
      .rel_o         (old_rel),
      .rob_id_i      (old_info.rob_id),
      .vd_read_i     (old_info.vd_read),
      .nregs_i       (old_info.nregs),
      .nf_i          (old_info.nf),
      .reg_shift_i   (old_info.reg_shift),
      .vd_old_preg_i (old_info.vd_old_preg),
      .stored0_i     (stored0_i),
      .stored1_i     (stored1_i),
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

  logic                       walked;
  logic        [BeatIdxW-1:0] ro_k_q;
  logic        [BeatIdxW-1:0] ro_ek_q;
  logic        [         2:0] ro_field_q;
  logic                       ro_field_last;
  ld_fault_t                  ro_fault_q;
  logic        [         6:0] ro_freed_q;
  logic                       ro_last;
  logic signed [         7:0] rel0;
  logic signed [         7:0] rel1;
  logic                       in0;
  logic                       in1;
  logic                       need0;
  logic                       need1;
  logic        [    RowW-1:0] row0;
  logic        [    RowW-1:0] row1;
  logic                       taken0;
  logic                       taken1;
  logic                       hit0;
  logic                       hit1;
  logic                       ready0;
  logic                       ready1;
  logic                       go_base;
  logic                       out_room;
  logic                       ro_go;
  logic                       beat_ready;
  logic                       g_ready;
  beat_t                      g_data;
  byte_mask_t                 g_poison;
  byte_mask_t                 g_err;
  logic        [         6:0] g_passed;
  logic                       g_owed;
  logic                       g_last_ok;
  ld_fault_t                  g_fault;

  assign walked        = info.strided || info.indexed || info.segment;
  assign ro_last       = ro_k_q == BeatIdxW'({info.nregs, 1'b0} - 5'd1);

  // A segment load leaves its fields beat by beat in turn, beat ek of every
  // field before beat ek + 1 of any, which is the order the segment walk
  // completes them in. ro_ek_q is the beat within the field.
  assign ro_field_last = ro_field_q == info.nf;

  always_comb begin
    rel0   = $signed({4'd0, ro_k_q}) - $signed({2'd0, info.first_beat});
    rel1   = rel0 + 8'sd1;
    in0    = rel0 >= 0 && rel0 < $signed({1'b0, info.row_count});
    in1    = rel1 >= 0 && rel1 < $signed({1'b0, info.row_count});
    need0  = in0 && !walked;
    need1  = in1 && !walked && info.base_offset != '0;
    row0   = RowW'(info.first_row) + RowW'(rel0);
    row1   = row0 + RowW'(1);
    taken0 = rel0 < $signed({1'b0, head_rows});
    taken1 = rel1 < $signed({1'b0, head_rows});
    hit0   = deliver_valid_i && !deliver_err_i && deliver_row_i == row0;
    hit1   = deliver_valid_i && !deliver_err_i && deliver_row_i == row1;
    ready0 = taken0 && (row_fill_i[row0] || (head_last_seen && !row_pend_i[row0]) || hit0);
    ready1 = taken1 && (row_fill_i[row1] || (head_last_seen && !row_pend_i[row1]) || hit1);
  end

  // A row keeps its state from its last load until the address unit takes
  // it again, so a row counts as ready only once the head load has taken
  // it. The address unit can take the rows of a burst some cycles after
  // the header, and a stale filled row would otherwise be passed and freed
  // before it is taken.

  // A row filled by an R beat in this cycle is compared with the rows the
  // read-out waits for, so the R channel reaches only this select. A beat
  // in error is taken one cycle later from the registered row state, which
  // keeps the R channel out of the byte selection.
  //
  // A strided beat waits for its assembly. Its last beat waits for the last
  // request, after which every row of the load is taken, and until no row
  // the walk has left has a read outstanding, because the pop frees them.
  assign go_base = count != '0 && !flush_hits(
      flush_i, info.rob_id
  ) && (!info.vd_read || old_ready) && out_room;
  assign g_last_ok = head_last_seen && !g_owed;
  assign beat_ready = walked ? g_ready && (!ro_last || g_last_ok)
                                   : (!need0 || ready0) && (!need1 || ready1);
  assign ro_go = go_base && beat_ready;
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
    if (head_fault.valid && (!prev_fault.valid || head_fault.elem < prev_fault.elem)) begin
      prev_fault = head_fault;
    end
    if (info.segment && g_fault.valid && (!prev_fault.valid || g_fault.elem < prev_fault.elem)) begin
      prev_fault = g_fault;
    end

    active    = beat_active(ro_ek_q, info.eew, vl_t'(info.vstart), info.vl, info.masked, head_mask);
    mask_bits = beat_mask_bits(ro_ek_q, info.eew, head_mask);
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
        elem = byte_elem(ro_ek_q, info.eew, x);
        if (!prev_fault.valid || elem < prev_fault.elem) begin
          beat_fault = '{valid: 1'b1, cause: CauseLoadAccess, elem: elem};
        end
      end
    end

    for (int unsigned x = 0; x < BeatBytes; x++) begin
      elem        = byte_elem(ro_ek_q, info.eew, x);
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

  // Rows the read-out has passed go back to the ring. A walked load frees
  // the rows its walk has passed in every cycle, not only as a beat leaves.
  // A segment walk can need more rows than the ring holds to complete one
  // field beat, and would otherwise wait for rows that only that beat's
  // departure frees.
  logic [6:0] freed_d;

  always_comb begin
    freed_d = ro_freed_q;
    if (ro_go && ro_last) begin
      freed_d = head_rows;
    end else if (walked) begin
      freed_d = g_passed;
    end else if (ro_go && rel1 > $signed({1'b0, info.row_count})) begin
      freed_d = info.row_count;
    end else if (ro_go && rel1 > 0) begin
      freed_d = 7'(rel1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ro_k_q     <= '0;
      ro_ek_q    <= '0;
      ro_field_q <= '0;
      ro_fault_q <= '0;
      ro_freed_q <= '0;
    end else if (head_flush || head_pop) begin
      ro_k_q     <= '0;
      ro_ek_q    <= '0;
      ro_field_q <= '0;
      ro_fault_q <= '0;
      ro_freed_q <= '0;
    end else begin
      ro_freed_q <= freed_d;
      if (ro_go) begin
        ro_k_q     <= ro_k_q + BeatIdxW'(1);
        ro_ek_q    <= ro_ek_q + BeatIdxW'(ro_field_last);
        ro_field_q <= ro_field_last ? 3'd0 : ro_field_q + 3'd1;
        ro_fault_q <= beat_fault;
      end
    end
  end

  // ==========================================================================
  // Row ring
  // ==========================================================================

  // Rows taken and rows freed are counted modulo twice the ring. The table
  // rewinds the taken count on a flush, and a flush of the head load also
  // returns the rows it has freed, which leaves the ring empty. The free
  // row count sent to the address unit is a counter of its own, stepped by
  // the rows taken and freed in the cycle. Only a flush loads it from the
  // two counts.
  logic [RowCntW-1:0] free_total_q;
  logic [RowCntW-1:0] free_step;
  logic [RowCntW-1:0] rows_free_q;
  logic [RowCntW-1:0] rows_free_base;

  assign free_step = RowCntW'(freed_d - ro_freed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_total_q <= '0;
    end else if (head_flush) begin
      free_total_q <= flush_total;
    end else begin
      free_total_q <= free_total_q + free_step;
    end
  end

  // The rewound taken count comes last in the sum, because it waits for
  // the flush search
  logic [RowCntW-1:0] free_kept;

  assign free_kept = RowCntW'(Rows) + free_total_q + free_step;

  always_comb begin
    if (head_flush) begin
      rows_free_base = RowCntW'(Rows);
    end else if (load_flush) begin
      rows_free_base = free_kept - flush_total;
    end else begin
      rows_free_base = rows_free_q - (alloc_valid_i ? RowCntW'(alloc_count_i) : '0) + free_step;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_free_q <= RowCntW'(Rows);
    end else begin
      rows_free_q <= rows_free_base;
    end
  end

  assign lsu_rsp_o.rows_free = (LdRowW + 1)'(rows_free_q);
  assign lsu_rsp_o.row_tail  = LdRowW'(alloc_total[RowW-1:0]);

  // ==========================================================================
  // Strided assembly
  // ==========================================================================

  ras_event_t            g_event;
  ras_event_t            wb_event;
  logic                  g_rd_en;
  logic       [RowW-1:0] g_rd_row;

  // A flush of the head load restarts the assembly in its own cycle, so the
  // walk does not wait for the flush compare
  ncv_mem_ldgather #(
      .Cfg(Cfg)
  ) u_gather (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (count != '0 && walked),
      .restart_i      (head_flush || head_pop),
      .indexed_i      (info.indexed),
      .unit_i         (info.unit_segment),
      .nf_i           (info.nf),
      .gather_bank_i  (info.gather_bank),
      .eew_i          (info.eew),
      .vl_i           (info.vl),
      .vstart_i       (info.vstart),
      .masked_i       (info.masked),
      .mask_i         (head_mask),
      .base_offset_i  (info.base_offset),
      .stride_low_i   (info.stride_low),
      .stride_small_i (info.stride_small),
      .first_row_i    (RowW'(info.first_row)),
      .last_seen_i    (head_last_seen),
      .rows_alloc_i   (head_rows),
      .fault_valid_i  (head_fault.valid),
      .fault_elem_i   (head_fault.elem),
      .k_i            (ro_ek_q),
      .field_i        (ro_field_q),
      .take_i         (go_base && walked && g_ready && (!ro_last || g_last_ok)),
      .row_pend_i     (row_pend_i),
      .row_fill_i     (row_fill_i),
      .row_err_i      (row_err_i),
      .row_skip_i     (row_skip_i),
      .record_valid_i (req_valid_i && cur_indexed && !req_i.skip && !req_i.fault),
      .record_bank_i  (cur_bank),
      .record_elem_i  (req_i.elem_first),
      .record_piece_i (req_i.piece),
      .record_row_i   (RowW'(req_i.row)),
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
      .owed_o         (g_owed),
      .fault_o        (g_fault),
      .event_o        (g_event)
  );

  // The assembly runs only while a strided load is at the head, when the
  // select reads no rows, so the buffer port and the error port are free.
  // The select reads its rows whether or not the beat goes, because the
  // read data is used only after a beat that went.
  assign buf_rd_en_o  = g_rd_en || (go_base && !walked && (need0 || need1));
  assign buf_rd_row_o = g_rd_en ? g_rd_row : row0;

  // Buffer errors are reported one cycle after the decode, because the
  // decode and the word count fill the cycle
  ras_event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= wb_event.valid ? wb_event : g_event;
    end
  end

  assign event_o = event_q;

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
        ek: ro_ek_q,
        eew: info.eew,
        preg: info.vd_preg[3'(ro_field_q<<info.reg_shift)+3'(ro_ek_q[BeatIdxW-1:1])],
        base_offset: info.base_offset,
        low_bank: row0[0],
        fill0: need0 && (row_fill_i[row0] || hit0),
        fill1: need1 && (row_fill_i[row1] || hit1),
        count0: info.base_offset == '0 || rel0 == 8'sd0 || ro_k_q == '0,
        row0: LdRowW'(row0),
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

  ncv_mem_ldwb #(
      .Cfg(Cfg)
  ) u_wb (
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
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_rows_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rows_free_q <= RowCntW'(Rows))
  else $error("load rows over-allocated");

  a_rows_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rows_free_q == RowCntW'(Rows) - (alloc_total - free_total_q))
  else $error("free row counter differs from the ring counts");

  a_alloc_within_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i |-> RowCntW'(alloc_count_i) <= rows_free_q)
  else $error("rows allocated past the free row count");

  // Rows go back to the ring only with no read outstanding. The row an R
  // beat fills in this cycle is the one exception, because the read-out
  // takes that beat at once.
  logic [RowW-1:0] owed_rel;
  logic            freed_owed;

  always_comb begin
    freed_owed = 1'b0;
    for (int unsigned i = 0; i < Rows; i++) begin
      owed_rel = RowW'(i) - free_total_q[RowW-1:0];
      if (RowCntW'(owed_rel) < free_step && row_pend_i[i]
          && !(deliver_valid_i && deliver_row_i == RowW'(i))) begin
        freed_owed = 1'b1;
      end
    end
  end

  a_freed_not_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !head_flush |-> !freed_owed)
  else $error("load row returned to the ring with a read outstanding");

  a_read_into_taken_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_i.skip && !req_i.fault && !req_i.shared |->
      RowCntW'(RowW'(RowW'(req_i.row) - RowW'(free_total_q)))
      < alloc_total - free_total_q + (alloc_valid_i ? RowCntW'(alloc_count_i) : '0))
  else $error("read sent into load row %0d after the read-out returned it", req_i.row);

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

  a_beats_per_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ro_go |-> ro_k_q < BeatIdxW'({info.nregs, 1'b0} - 5'd1) || ro_last)
  else $error("read-out past the destination group");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

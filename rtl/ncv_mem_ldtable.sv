// ============================================================================
// ncv_mem_ldtable.sv
// Load table, mask slots and gather bank owner
// ============================================================================

module ncv_mem_ldtable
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

    input logic         alloc_valid_i,
    input logic   [2:0] alloc_count_i,
    input flush_t       flush_i,

    // Head load, which the read-out drains
    input  logic                 head_pop_i,
    output ld_count_t            count_o,
    output ld_info_t             head_o,
    output logic      [Vlen-1:0] head_mask_o,
    output logic                 head_last_seen_o,
    output logic      [     6:0] head_rows_o,
    output ld_fault_t            head_fault_o,

    // Youngest load, which channel requests belong to
    output logic       cur_indexed_o,
    output logic       cur_bank_o,
    output logic [1:0] record_clear_o,

    // Load at the old destination reader, relative to the head. The offset
    // reaches the table depth, whose top bit drops in the slot index.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ld_count_t old_rel_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ld_info_t  old_info_o,

    // Oldest flushed load, relative to the head, and the rows of the loads
    // older than it
    output ld_count_t            flush_rel_o,
    output logic                 load_flush_o,
    output logic                 head_flush_o,
    output logic      [LdRowW:0] kept_rows_o
);

  typedef logic [LdSlotW-1:0] slot_t;
  typedef logic [MaskSlotW:0] mask_ptr_t;

  // ==========================================================================
  // Entries
  // ==========================================================================

  ld_info_t  [LdSlots-1:0] info_q;
  logic      [   Vlen-1:0] mask_q        [MaskSlots];
  mask_ptr_t               mask_head_q;
  mask_ptr_t               mask_tail_q;
  logic                    mask_room;
  logic                    hdr_take;
  logic      [LdSlots-1:0] last_seen_q;
  logic      [        6:0] rows_q        [  LdSlots];
  ld_fault_t [LdSlots-1:0] chan_fault_q;
  slot_t                   head_q;
  ld_count_t               count_q;
  ld_count_t               count_d;
  slot_t                   cur_slot;
  slot_t                   new_slot;
  logic                    gather_bank_q;

  // A masked load also needs a mask slot
  assign mask_room   = mask_tail_q - mask_head_q != mask_ptr_t'(MaskSlots);
  assign hdr_ready_o = count_q != ld_count_t'(LdSlots) && (!hdr_i.masked || mask_room);
  assign hdr_take    = hdr_valid_i && hdr_ready_o;
  assign cur_slot    = head_q + slot_t'(count_q) - slot_t'(1);
  assign new_slot    = head_q + slot_t'(count_q);

  // Rows taken per load, modulo 128. A load's first rows can be taken in
  // the cycle its header is accepted.
  slot_t alloc_slot;

  assign alloc_slot = hdr_take ? new_slot : cur_slot;

  always_ff @(posedge clk_i) begin
    if (hdr_take) begin
      rows_q[new_slot] <= '0;
    end
    if (alloc_valid_i) begin
      rows_q[alloc_slot] <= (hdr_take ? 7'd0 : rows_q[alloc_slot]) + 7'(alloc_count_i);
    end
  end

  // Oldest flushed slot. Flushes hit a suffix in program order.
  ld_count_t flush_rel;

  always_comb begin
    flush_rel = count_q;
    for (int i = LdSlots - 1; i >= 0; i--) begin
      if (ld_count_t'(i) < count_q && flush_hits(flush_i, info_q[head_q+slot_t'(i)].rob_id)) begin
        flush_rel = ld_count_t'(i);
      end
    end
  end

  logic load_flush;

  assign load_flush = flush_rel != count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      count_q      <= '0;
      last_seen_q  <= '0;
      chan_fault_q <= '0;
    end else begin
      head_q  <= head_q + slot_t'(head_pop_i);
      count_q <= count_d;
      if (hdr_take) begin
        last_seen_q[new_slot]  <= 1'b0;
        chan_fault_q[new_slot] <= '0;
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
    count_d = count_q - ld_count_t'(head_pop_i);
    if (hdr_take) begin
      count_d = count_d + ld_count_t'(1);
    end
    if (load_flush) begin
      count_d = flush_rel - ld_count_t'(head_pop_i);
    end
  end

  // Field f of a segment load fills registers f << reg_shift on, with
  // nregs = (nf + 1) << reg_shift
  logic       hdr_segment;
  logic [1:0] hdr_reg_shift;
  logic [4:0] hdr_fields;

  assign hdr_segment = hdr_i.nf != '0 && hdr_i.kind != UnitWhole;
  assign hdr_fields  = 5'(hdr_i.nf) + 5'd1;

  always_comb begin
    if (7'(hdr_i.nregs) >= {hdr_fields, 2'd0}) begin
      hdr_reg_shift = 2'd2;
    end else if (7'(hdr_i.nregs) >= {1'b0, hdr_fields, 1'b0}) begin
      hdr_reg_shift = 2'd1;
    end else begin
      hdr_reg_shift = 2'd0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_take) begin
      info_q[new_slot] <= '{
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
          segment: hdr_segment,
          unit_segment: hdr_segment && hdr_i.mop == MopUnit,
          nf: hdr_segment ? hdr_i.nf : 3'd0,
          reg_shift: hdr_reg_shift,
          gather_bank: gather_bank_q,
          stride_low: hdr_i.stride_low,
          stride_small: hdr_i.stride_small,
          mask_ptr: mask_tail_q
      };
    end
    if (hdr_take && hdr_i.masked) begin
      mask_q[mask_tail_q[MaskSlotW-1:0]] <= hdr_i.mask;
    end
  end

  // Mask slots are a ring in load order. A flush returns the tail to the
  // pointer the oldest flushed load saw at its header.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_head_q <= '0;
      mask_tail_q <= '0;
    end else begin
      mask_head_q <= mask_head_q + mask_ptr_t'(head_pop_i && info_q[head_q].masked);
      if (load_flush) begin
        mask_tail_q <= info_q[head_q+slot_t'(flush_rel)].mask_ptr;
      end else if (hdr_take && hdr_i.masked) begin
        mask_tail_q <= mask_tail_q + mask_ptr_t'(1);
      end
    end
  end

  // ==========================================================================
  // Gather element table owner
  // ==========================================================================

  // Gathers take the two banks of the element table in turn, so the pieces
  // of a gather wait on the channel only while the gather two ahead of it
  // is still in the load table. A bank is cleared when its gather leaves or
  // is flushed.
  logic       older_same_bank;
  logic [1:0] kept_bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_bank_q <= 1'b0;
    end else if (load_flush) begin
      gather_bank_q <= info_q[head_q+slot_t'(flush_rel)].gather_bank;
    end else if (hdr_take && hdr_i.mop inside {MopIdxUnord, MopIdxOrd}) begin
      gather_bank_q <= !gather_bank_q;
    end
  end

  always_comb begin
    older_same_bank = 1'b0;
    kept_bank       = '0;
    for (int i = 0; i < LdSlots; i++) begin
      if (ld_count_t'(i + 1) < count_q && info_q[head_q+slot_t'(i)].indexed
          && info_q[head_q+slot_t'(i)].gather_bank == info_q[cur_slot].gather_bank) begin
        older_same_bank = 1'b1;
      end
      if (ld_count_t'(i) < flush_rel && info_q[head_q+slot_t'(i)].indexed) begin
        kept_bank[info_q[head_q+slot_t'(i)].gather_bank] = 1'b1;
      end
    end
  end

  assign req_hold_o = count_q != '0 && info_q[cur_slot].indexed && older_same_bank;

  for (genvar b = 0; b < 2; b++) begin : gen_clear
    assign record_clear_o[b] = (head_pop_i && info_q[head_q].indexed
                                && info_q[head_q].gather_bank == 1'(b))
                               || (load_flush && !kept_bank[b]);
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // Rows of the loads older than the oldest flushed one
  always_comb begin
    kept_rows_o = '0;
    for (int i = 0; i < LdSlots; i++) begin
      if (ld_count_t'(i) < flush_rel) begin
        kept_rows_o = kept_rows_o + (LdRowW + 1)'(rows_q[head_q+slot_t'(i)]);
      end
    end
  end

  assign count_o = count_q;
  assign head_o = info_q[head_q];
  assign head_mask_o = info_q[head_q].masked ? mask_q[info_q[head_q].mask_ptr[MaskSlotW-1:0]] : '1;
  assign head_last_seen_o = last_seen_q[head_q];
  assign head_rows_o = rows_q[head_q];
  assign head_fault_o = chan_fault_q[head_q];
  assign cur_indexed_o = info_q[cur_slot].indexed;
  assign cur_bank_o = info_q[cur_slot].gather_bank;
  assign old_info_o = info_q[head_q+slot_t'(old_rel_i)];
  assign flush_rel_o = flush_rel;
  assign load_flush_o = load_flush;
  assign head_flush_o = load_flush && flush_rel == '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (LdSlots >= RobEntries)
    else $fatal(1, "load table shallower than the ROB");
  end

  a_hdr_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_valid_i |-> count_q != ld_count_t'(LdSlots))
  else $error("load header pushed into a full table");

  a_mask_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mask_tail_q - mask_head_q <= mask_ptr_t'(MaskSlots))
  else $error("mask slots over-allocated");

  a_req_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> count_q != '0 && req_i.rob_id == info_q[cur_slot].rob_id)
  else $error("load request without its header");

  a_no_alloc_on_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_flush |-> !alloc_valid_i)
  else $error("rows allocated in the cycle a load is flushed");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

// ============================================================================
// ncv_mem_ldtable.sv
// Load table, mask slots and gather bank owner
// ============================================================================

module ncv_mem_ldtable
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
  import ncv_mem_pkg::*;
#(
    parameter  ncv_cfg_t    Cfg        = NcvCfg,
    localparam int unsigned RowW       = $clog2(Cfg.load_beats),
    localparam int unsigned LdSlots    = Cfg.rob_entries,
    localparam int unsigned LdSlotW    = $clog2(LdSlots),
    localparam type         ld_count_t = logic                  [LdSlotW:0]
) (
    input logic clk_i,
    input logic rst_ni,

    // Load headers and requests taken from the channel. Only the fault,
    // skip and last fields of a request are used here.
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
    output logic       skip_rows_o,

    // Load at the old destination reader, relative to the head. The offset
    // reaches the table depth, whose top bit drops in the slot index.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ld_count_t old_rel_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ld_info_t  old_info_o,

    // Oldest flushed load, relative to the head
    output ld_count_t flush_rel_o,
    output logic      load_flush_o,
    output logic      head_flush_o,

    // Rows taken so far, and before the oldest flushed load, modulo twice
    // the ring
    output logic [RowW:0] alloc_total_o,
    output logic [RowW:0] flush_total_o
);

  typedef logic [LdSlotW-1:0] slot_t;
  typedef logic [LdSlots-1:0] slot_vec_t;
  typedef logic [MaskSlotW:0] mask_ptr_t;
  typedef logic [RowW:0] row_total_t;

  function automatic slot_vec_t slot_bit(slot_t slot);
    return slot_vec_t'(1) << slot;
  endfunction

  function automatic slot_vec_t rotate_up(slot_vec_t vec);
    return {vec[LdSlots-2:0], vec[LdSlots-1]};
  endfunction

  function automatic slot_t slot_index(slot_vec_t vec);
    slot_t index;
    index = '0;
    for (int s = 0; s < LdSlots; s++) begin
      index |= vec[s] ? slot_t'(s) : '0;
    end
    return index;
  endfunction

  // ==========================================================================
  // Entries
  // ==========================================================================

  ld_info_t   [LdSlots-1:0] info_q;
  logic       [   Vlen-1:0] mask_q        [MaskSlots];
  row_total_t [LdSlots-1:0] start_q;
  logic       [LdSlots-1:0] valid_q;
  mask_ptr_t                mask_head_q;
  mask_ptr_t                mask_tail_q;
  logic                     mask_room;
  logic                     hdr_take;
  logic       [LdSlots-1:0] last_seen_q;
  logic       [        6:0] rows_q        [  LdSlots];
  logic       [LdSlots-1:0] took_q;
  ld_fault_t  [LdSlots-1:0] chan_fault_q;
  slot_t                    head_q;
  slot_vec_t                head_bit_q;
  slot_t                    tail_q;
  ld_count_t                count_q;
  ld_count_t                count_d;
  slot_t                    cur_slot;
  slot_t                    new_slot;
  logic                     gather_bank_q;
  row_total_t               alloc_total_q;
  ld_info_t                 hdr_info;

  // A masked load also needs a mask slot
  assign mask_room   = mask_tail_q - mask_head_q != mask_ptr_t'(MaskSlots);
  assign hdr_ready_o = count_q != ld_count_t'(LdSlots) && (!hdr_i.masked || mask_room);
  assign hdr_take    = hdr_valid_i && hdr_ready_o;
  assign cur_slot    = tail_q - slot_t'(1);
  assign new_slot    = tail_q;

  // Rows taken per load, modulo 128, and whether the load has taken any.
  // A strided load can take a multiple of 128 rows, so the count never
  // stands for the flag. A load's first rows can be taken in the cycle its
  // header is accepted.
  slot_t alloc_slot;

  assign alloc_slot = hdr_take ? new_slot : cur_slot;

  always_ff @(posedge clk_i) begin
    if (hdr_take) begin
      rows_q[new_slot]  <= '0;
      took_q[new_slot]  <= 1'b0;
      start_q[new_slot] <= alloc_total_q;
    end
    if (alloc_valid_i) begin
      rows_q[alloc_slot] <= (hdr_take ? 7'd0 : rows_q[alloc_slot]) + 7'(alloc_count_i);
      took_q[alloc_slot] <= 1'b1;
    end
  end

  // ==========================================================================
  // Flush
  // ==========================================================================

  // Flushes hit a suffix in program order, so the oldest flushed load is
  // the hit entry whose older neighbour is not hit, or the head.
  //
  // The distance from the head is taken in slot width and only then
  // widened. A subtraction at the count width would add the table depth
  // whenever the oldest flushed slot lies past the end of the ring.
  slot_vec_t  flush_hit;
  slot_vec_t  flush_first;
  slot_t      flush_slot;
  ld_count_t  flush_rel;
  logic       load_flush;
  mask_ptr_t  flush_mask_ptr;
  logic       flush_bank;
  row_total_t flush_total;

  always_comb begin
    for (int s = 0; s < LdSlots; s++) begin
      flush_hit[s] = valid_q[s] && flush_hits(flush_i, info_q[s].rob_id);
    end
    flush_first    = flush_hit & (head_bit_q | ~rotate_up(flush_hit));
    load_flush     = |flush_hit;
    flush_slot     = slot_index(flush_first);
    flush_rel      = load_flush ? ld_count_t'(slot_t'(flush_slot - head_q)) : count_q;

    flush_mask_ptr = '0;
    flush_bank     = 1'b0;
    flush_total    = '0;
    for (int s = 0; s < LdSlots; s++) begin
      flush_mask_ptr |= flush_first[s] ? info_q[s].mask_ptr : '0;
      flush_bank |= flush_first[s] && info_q[s].gather_bank;
      flush_total |= flush_first[s] ? start_q[s] : '0;
    end
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================

  always_comb begin
    count_d = count_q - ld_count_t'(head_pop_i);
    if (hdr_take) begin
      count_d = count_d + ld_count_t'(1);
    end
    if (load_flush) begin
      count_d = flush_rel - ld_count_t'(head_pop_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      head_bit_q    <= slot_vec_t'(1);
      tail_q        <= '0;
      count_q       <= '0;
      valid_q       <= '0;
      last_seen_q   <= '0;
      chan_fault_q  <= '0;
      alloc_total_q <= '0;
    end else begin
      head_q  <= head_q + slot_t'(head_pop_i);
      count_q <= count_d;
      if (head_pop_i) begin
        head_bit_q <= rotate_up(head_bit_q);
      end
      if (load_flush) begin
        tail_q        <= flush_slot;
        valid_q       <= valid_q & ~flush_hit & ~(head_pop_i ? head_bit_q : '0);
        alloc_total_q <= flush_total;
      end else begin
        tail_q <= tail_q + slot_t'(hdr_take);
        valid_q <= (valid_q & ~(head_pop_i ? head_bit_q : '0)) | (hdr_take ? slot_bit(
            new_slot
        ) : '0);
        alloc_total_q <= alloc_total_q + (alloc_valid_i ? row_total_t'(alloc_count_i) : '0);
      end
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

  // ==========================================================================
  // Headers
  // ==========================================================================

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

  assign hdr_info = '{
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

  always_ff @(posedge clk_i) begin
    if (hdr_take) begin
      info_q[new_slot] <= hdr_info;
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
      mask_head_q <= mask_head_q + mask_ptr_t'(head_pop_i && head_o.masked);
      if (load_flush) begin
        mask_tail_q <= flush_mask_ptr;
      end else if (hdr_take && hdr_i.masked) begin
        mask_tail_q <= mask_tail_q + mask_ptr_t'(1);
      end
    end
  end

  // ==========================================================================
  // Head record
  // ==========================================================================

  // The head record and mask are kept in registers loaded one cycle ahead,
  // because a table lookup by the head pointer sits in front of every
  // read-out path. A header written into the slot that becomes the head
  // goes straight in.
  ld_info_t                 next_info;
  logic                     head_load_hdr;
  logic     [     Vlen-1:0] next_mask;
  logic     [MaskSlotW-1:0] next_mask_slot;
  ld_info_t                 head_info_q;
  logic     [     Vlen-1:0] head_mask_q;

  always_comb begin
    next_info = '0;
    for (int s = 0; s < LdSlots; s++) begin
      next_info = ld_info_t'(next_info | (head_bit_q[(s+LdSlots-1)%LdSlots] ? info_q[s] : '0));
    end
    head_load_hdr  = hdr_take && count_q == ld_count_t'(head_pop_i);
    next_mask_slot = mask_head_q[MaskSlotW-1:0] + MaskSlotW'(head_info_q.masked);
    next_mask      = next_info.masked ? mask_q[next_mask_slot] : '1;
  end

  // The read-out decodes the head record while the table is empty, and the
  // free row count loads from that decode in every cycle. The record is
  // reset to keep an unknown start value out of the count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_info_q <= '0;
    end else if (head_load_hdr) begin
      head_info_q <= hdr_info;
    end else if (head_pop_i) begin
      head_info_q <= next_info;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load_hdr) begin
      head_mask_q <= hdr_i.masked ? hdr_i.mask : '1;
    end else if (head_pop_i) begin
      head_mask_q <= next_mask;
    end
  end

  // ==========================================================================
  // Gather element table owner
  // ==========================================================================

  // Gathers take the two banks of the element table in turn, so the pieces
  // of a gather wait on the channel only while the gather two ahead of it
  // is still in the load table. A bank is cleared when its gather leaves or
  // is flushed.
  slot_vec_t slot_indexed;
  slot_vec_t slot_bank;
  logic [1:0] kept_bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_bank_q <= 1'b0;
    end else if (load_flush) begin
      gather_bank_q <= flush_bank;
    end else if (hdr_take && hdr_i.mop inside {MopIdxUnord, MopIdxOrd}) begin
      gather_bank_q <= !gather_bank_q;
    end
  end

  always_comb begin
    for (int s = 0; s < LdSlots; s++) begin
      slot_indexed[s] = info_q[s].indexed;
      slot_bank[s]    = info_q[s].gather_bank;
    end
    kept_bank[0] = |(valid_q & ~flush_hit & slot_indexed & ~slot_bank);
    kept_bank[1] = |(valid_q & ~flush_hit & slot_indexed & slot_bank);
  end

  for (genvar b = 0; b < 2; b++) begin : gen_clear
    assign record_clear_o[b] = (head_pop_i && head_info_q.indexed
                                && head_info_q.gather_bank == 1'(b))
                               || (load_flush && !kept_bank[b]);
  end

  // The youngest load and the hold on its requests are registered from
  // the table as it will be in the next cycle. A load that leaves the head
  // still counts for one more cycle, which only delays a release.
  slot_vec_t cur_next;
  slot_vec_t valid_next;
  logic      cur_indexed_d;
  logic      cur_bank_d;
  logic      cur_indexed_q;
  logic      cur_bank_q;
  logic      req_hold_d;
  logic      req_hold_q;
  slot_vec_t flush_cur;

  always_comb begin
    flush_cur     = {flush_first[0], flush_first[LdSlots-1:1]};

    cur_indexed_d = cur_indexed_q;
    cur_bank_d    = cur_bank_q;
    cur_next      = slot_bit(cur_slot);
    valid_next    = valid_q;
    if (load_flush) begin
      cur_indexed_d = |(flush_cur & slot_indexed);
      cur_bank_d    = |(flush_cur & slot_bank);
      cur_next      = flush_cur;
      valid_next    = valid_q & ~flush_hit;
    end else if (hdr_take) begin
      cur_indexed_d = hdr_info.indexed;
      cur_bank_d    = hdr_info.gather_bank;
      cur_next      = slot_bit(new_slot);
    end

    req_hold_d = cur_indexed_d
                 && |(valid_next & ~cur_next & slot_indexed
                      & (cur_bank_d ? slot_bank : ~slot_bank));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_indexed_q <= 1'b0;
      cur_bank_q    <= 1'b0;
      req_hold_q    <= 1'b0;
    end else begin
      cur_indexed_q <= cur_indexed_d;
      cur_bank_q    <= cur_bank_d;
      req_hold_q    <= req_hold_d;
    end
  end

  assign req_hold_o = req_hold_q;

  // A skip of a strided or unit-stride load names rows the load has taken,
  // in this cycle at the latest, and that will never be read. A load that
  // takes no rows, and a gather's closing skip, name the row tail instead,
  // which can be a live row when the ring is full, so they mark nothing.
  assign skip_rows_o = req_valid_i && req_i.skip && !cur_indexed_q
                       && (took_q[cur_slot] || alloc_valid_i);

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // The reader's load is picked by a decoded slot
  slot_vec_t old_bit;
  ld_info_t  old_info;

  always_comb begin
    old_bit  = slot_bit(head_q + slot_t'(old_rel_i));
    old_info = '0;
    for (int s = 0; s < LdSlots; s++) begin
      old_info = ld_info_t'(old_info | (old_bit[s] ? info_q[s] : '0));
    end
  end

  always_comb begin
    head_last_seen_o = |(head_bit_q & last_seen_q);
    head_rows_o      = '0;
    head_fault_o     = '0;
    for (int s = 0; s < LdSlots; s++) begin
      head_rows_o  = head_rows_o | (head_bit_q[s] ? rows_q[s] : '0);
      head_fault_o = ld_fault_t'(head_fault_o | (head_bit_q[s] ? chan_fault_q[s] : '0));
    end
  end

  // The head flush compares the head record directly, because the flush
  // search reaches the read-out and the gather walk too late.
  assign count_o       = count_q;
  assign head_o        = head_info_q;
  assign head_mask_o   = head_mask_q;
  assign cur_indexed_o = cur_indexed_q;
  assign cur_bank_o    = cur_bank_q;
  assign old_info_o    = old_info;
  assign flush_rel_o   = flush_rel;
  assign load_flush_o  = load_flush;
  assign head_flush_o  = count_q != '0 && flush_hits(flush_i, head_info_q.rob_id);
  assign alloc_total_o = alloc_total_q;
  assign flush_total_o = flush_total;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_hdr_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_valid_i |-> count_q != ld_count_t'(LdSlots))
  else $error("load header pushed into a full table");

  a_count_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == ld_count_t'($countones(
      valid_q
  )))
  else $error("load count differs from the valid entries");

  a_mask_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mask_tail_q - mask_head_q <= mask_ptr_t'(MaskSlots))
  else $error("mask slots over-allocated");

  a_req_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> count_q != '0 && req_i.rob_id == info_q[cur_slot].rob_id)
  else $error("load request without its header");

  a_head_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_flush_o == (load_flush && flush_rel == '0))
  else $error("head flush differs from the flush search");

  a_head_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q != '0 |-> head_info_q == info_q[head_q])
  else $error("head record differs from the head entry");

  a_no_alloc_on_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_flush |-> !alloc_valid_i)
  else $error("rows allocated in the cycle a load is flushed");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

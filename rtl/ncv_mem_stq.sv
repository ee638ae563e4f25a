// ============================================================================
// ncv_mem_stq.sv
// Store table, data buffer, address queue and drain
// ============================================================================

module ncv_mem_stq
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
  import ncv_mem_pkg::*;
#(
    parameter  ncv_cfg_t    Cfg     = NcvCfg,
    localparam int unsigned StSlots = Cfg.rob_entries,
    localparam int unsigned StSlotW = $clog2(StSlots),
    localparam int unsigned StBeats = Cfg.store_beats,
    localparam int unsigned StBeatW = $clog2(StBeats),
    localparam int unsigned AqDepth = Cfg.store_addr_entries,
    localparam int unsigned AqW     = $clog2(AqDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Channel. The header's load fields and a request's row are not used
    // for stores, and commit needs only its store fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      hdr_valid_i,
    output logic      hdr_ready_o,
    input  lsu_insn_t hdr_i,
    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  lsu_req_t  req_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Store data
    input  logic        beat_valid_i,
    output logic        beat_ready_o,
    input  store_beat_t beat_i,

    output logic    status_valid_o,
    output status_t status_o,

    /* verilator lint_off UNUSEDSIGNAL */
    input commit_t commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input flush_t  flush_i,

    // Load hold, the result registered for the request of the cycle before
    input  logic [BlockW-1:0] load_block_i,
    input  logic [       1:0] load_beats_m1_i,
    output logic              load_hold_o,
    output logic              range_live_o,

    // Drain towards the write engine
    output logic    job_valid_o,
    input  logic    job_ready_i,
    output st_job_t job_o,

    // Store records for the write engine
    output st_info_t [  StSlots-1:0]              info_o,
    output logic     [MaskSlots-1:0][   Vlen-1:0] mask_o,
    output vl_t      [  StSlots-1:0]              lim_o,
    output logic     [  StSlots-1:0][StBeatW-1:0] data_base_o,
    input  logic     [  StSlots-1:0]              w_busy_i,
    input  logic     [  StSlots-1:0]              b_busy_i,

    // Data buffer read, positions p and p + 1
    input  logic                         data_rd_en_i,
    input  logic [StBeatW-1:0]           data_rd_pos_i,
    output logic [        1:0][BufW-1:0] data_rd_o,

    output logic idle_o
);

  typedef logic [StSlotW-1:0] slot_t;
  typedef logic [StSlotW:0] slot_cnt_t;
  typedef logic [AqW:0] aq_cnt_t;
  typedef logic [StBeatW:0] data_cnt_t;
  typedef logic [MaskSlotW:0] mask_ptr_t;

  typedef struct packed {
    logic       valid;
    exc_cause_e cause;
    vl_t        elem;
  } fault_t;

  // ==========================================================================
  // Slot ring
  // ==========================================================================

  // Counts relative to the head, each a prefix in program order:
  // headers, data started, status sent, committed, drain read, data freed.
  slot_t                                 head_q;
  slot_cnt_t                             hdr_n_q;
  slot_cnt_t                             data_n_q;
  slot_cnt_t                             stat_n_q;
  slot_cnt_t                             commit_n_q;
  slot_cnt_t                             drain_n_q;
  slot_cnt_t                             free_n_q;

  st_info_t  [  StSlots-1:0]             info_q;
  logic      [MaskSlots-1:0][  Vlen-1:0] mask_q;
  mask_ptr_t                             mask_head_q;
  mask_ptr_t                             mask_tail_q;
  logic      [  StSlots-1:0]             last_seen_q;
  fault_t    [  StSlots-1:0]             fault_q;
  fault_t    [  StSlots-1:0]             poison_q;
  aq_cnt_t   [  StSlots-1:0]             aq_count_q;
  logic      [  StSlots-1:0]             range_q;
  logic      [  StSlots-1:0][BlockW-1:0] lo_q;
  logic      [  StSlots-1:0][BlockW-1:0] hi_q;
  data_cnt_t [  StSlots-1:0]             data_base_q;
  aq_cnt_t   [  StSlots-1:0]             aq_keep_q;
  logic      [  StSlots-1:0][       4:0] data_cnt_q;
  logic      [  StSlots-1:0]             data_done_q;
  rob_id_t   [  StSlots-1:0]             data_rob_q;

  // Relative counts reach StSlots, whose top bit drops in the slot index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_t slot_at(slot_cnt_t rel);
    return head_q + slot_t'(rel);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Flush
  // --------------------------------------------------------------------------

  // The flush is decided on the physical slots. The stores it reaches are
  // consecutive in program order, so the oldest of them is the one whose
  // predecessor is not reached, or the head. A flush then selects registered
  // values of that slot with an AND-OR and does not encode its distance to
  // the head first.
  logic                    commit_store;
  slot_cnt_t [StSlots-1:0] slot_rel;
  logic      [StSlots-1:0] hdr_live;
  logic      [StSlots-1:0] data_live;
  logic      [StSlots-1:0] committed;
  logic      [StSlots-1:0] commit_next;
  logic      [StSlots-1:0] hdr_hit;
  logic      [StSlots-1:0] data_hit;
  logic      [StSlots-1:0] flush_hit;
  logic      [StSlots-1:0] flush_first;
  slot_cnt_t               flush_rel;
  logic                    st_flush;
  logic                    flush_data;

  // The ROB broadcasts a trapping commit and its flush in one cycle, so the
  // store committed in the flush cycle is kept
  assign commit_store = commit_i.valid && commit_i.is_store;

  // The distance to the head is taken in slot width, so that a slot past the
  // end of the ring wraps. A cast to the count width would widen the
  // subtraction and push every such slot out of the table.
  always_comb begin
    for (int s = 0; s < StSlots; s++) begin
      slot_rel[s] = {1'b0, slot_t'(slot_t'(s) - head_q)};
      hdr_live[s] = slot_rel[s] < hdr_n_q;
      data_live[s] = slot_rel[s] < data_n_q;
      committed[s] = slot_rel[s] < commit_n_q;
      commit_next[s] = slot_rel[s] == commit_n_q;
      hdr_hit[s] = flush_hits(flush_i, info_q[s].rob_id);
      data_hit[s] = flush_hits(flush_i, data_rob_q[s]);
      flush_hit[s] = !committed[s] && !(commit_store && commit_next[s])
                     && ((hdr_live[s] && hdr_hit[s]) || (data_live[s] && data_hit[s]));
    end

    for (int s = 0; s < StSlots; s++) begin
      flush_first[s] = flush_hit[s] && (slot_t'(s) == head_q || !flush_hit[slot_t'(s-1)]);
    end

    flush_rel = '0;
    for (int s = 0; s < StSlots; s++) begin
      flush_rel |= flush_first[s] ? slot_rel[s] : '0;
    end
  end

  // flush_data (the flush reaches a store with data) is taken from the hits
  // directly, to keep it off the select
  assign st_flush   = |flush_hit;
  assign flush_data = |(flush_hit & data_live);

  // ==========================================================================
  // Channel
  // ==========================================================================

  aq_cnt_t               aq_head_q;
  aq_cnt_t               aq_used_q;
  aq_cnt_t               aq_tail;
  logic                  hdr_take;
  logic                  req_take;
  logic                  req_entry;
  slot_t                 cur_slot;
  logic     [BlockW-1:0] req_block;
  logic     [BlockW-1:0] req_end;

  // Requests always belong to the newest header, so its record is also kept
  // in a register of its own, off the slot mux. The segment reciprocal of
  // a unit-stride segment store is looked up here as well.
  st_info_t              cur_info_q;
  logic     [      11:0] cur_recip_q;

  // The queue holds every entry of one store (at most one per data byte),
  // so the oldest store always fits and drains
  assign aq_tail = aq_head_q + aq_used_q;
  assign hdr_ready_o = hdr_n_q != slot_cnt_t'(StSlots)
                       && (!hdr_i.masked || mask_tail_q - mask_head_q != mask_ptr_t'(MaskSlots));
  assign req_entry = !req_i.skip && !req_i.fault;
  assign req_ready_o = !req_entry || aq_used_q < aq_cnt_t'(AqDepth);
  assign hdr_take = hdr_valid_i && hdr_ready_o;
  assign req_take = req_valid_i && req_ready_o;
  assign cur_slot = slot_at(hdr_n_q - slot_cnt_t'(1));
  assign req_block = req_i.paddr[PaddrW-1:5];
  assign req_end = req_block + BlockW'(req_i.beats_m1) + BlockW'(1);

  // --------------------------------------------------------------------------
  // Header
  // --------------------------------------------------------------------------

  // A segment form with EMUL of k registers per field holds nf + 1 fields
  // of 2k beats each in nregs = k (nf + 1) registers
  logic           hdr_segment;
  st_walk_e       hdr_walk;
  logic     [1:0] hdr_field_shift;
  logic     [4:0] hdr_fields;

  assign hdr_segment = hdr_i.nf != '0 && hdr_i.kind != UnitWhole;
  assign hdr_fields  = 5'(hdr_i.nf) + 5'd1;

  always_comb begin
    unique case (hdr_i.mop)
      MopStrided:             hdr_walk = StStrided;
      MopIdxUnord, MopIdxOrd: hdr_walk = StIndexed;
      default:                hdr_walk = hdr_segment ? StSegUnit : StUnit;
    endcase
    if (7'(hdr_i.nregs) >= {hdr_fields, 2'd0}) begin
      hdr_field_shift = 2'd3;
    end else if (7'(hdr_i.nregs) >= {1'b0, hdr_fields, 1'b0}) begin
      hdr_field_shift = 2'd2;
    end else begin
      hdr_field_shift = 2'd1;
    end
  end

  st_info_t hdr_info;

  assign hdr_info = '{
          rob_id: hdr_i.rob_id,
          eew: hdr_i.eew,
          vl: hdr_i.vl,
          vstart: hdr_i.vstart,
          masked: hdr_i.masked,
          nregs: hdr_i.nregs,
          base_offset: hdr_i.base_offset,
          walk: hdr_walk,
          nf: hdr_segment ? hdr_i.nf : 3'd0,
          field_shift: hdr_field_shift,
          stride_low: hdr_i.stride_low,
          stride_small: hdr_i.stride_small,
          mask_ptr: mask_tail_q
      };

  always_ff @(posedge clk_i) begin
    if (hdr_take) begin
      info_q[slot_at(hdr_n_q)] <= hdr_info;
      cur_info_q               <= hdr_info;
      cur_recip_q              <= SegRecip[hdr_info.nf];
    end
    if (hdr_take && hdr_i.masked) begin
      mask_q[mask_tail_q[MaskSlotW-1:0]] <= hdr_i.mask;
    end
    if (req_take && req_entry) begin
      if (!range_q[cur_slot] || req_block < lo_q[cur_slot]) begin
        lo_q[cur_slot] <= req_block;
      end
      if (!range_q[cur_slot] || req_end > hi_q[cur_slot]) begin
        hi_q[cur_slot] <= req_end;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seen_q <= '0;
      fault_q     <= '0;
      aq_count_q  <= '0;
      range_q     <= '0;
    end else begin
      if (hdr_take) begin
        last_seen_q[slot_at(hdr_n_q)] <= 1'b0;
        fault_q[slot_at(hdr_n_q)]     <= '0;
        aq_count_q[slot_at(hdr_n_q)]  <= '0;
        range_q[slot_at(hdr_n_q)]     <= 1'b0;
      end
      if (req_take) begin
        if (req_i.last) begin
          last_seen_q[cur_slot] <= 1'b1;
        end
        if (req_i.fault && (!fault_q[cur_slot].valid
                            || vl_t'(req_i.fault_elem) < fault_q[cur_slot].elem)) begin
          fault_q[cur_slot] <= '{valid: 1'b1, cause: req_i.cause, elem: vl_t'(req_i.fault_elem)};
        end
        if (req_entry) begin
          aq_count_q[cur_slot] <= aq_count_q[cur_slot] + aq_cnt_t'(1);
          range_q[cur_slot]    <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Address queue
  // ==========================================================================

  st_aq_entry_t aq_rd;
  logic         aq_rd_en;

  ncv_mem_staq #(
      .Cfg(Cfg)
  ) u_aq (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_i     (req_take && req_entry),
      .req_i    (req_i),
      .info_i   (cur_info_q),
      .recip_i  (cur_recip_q),
      .wr_addr_i(AqW'(aq_tail)),
      .rd_en_i  (aq_rd_en),
      .rd_addr_i(AqW'(aq_head_q)),
      .rd_o     (aq_rd)
  );

  // ==========================================================================
  // Store data
  // ==========================================================================

  data_cnt_t data_head_q;
  data_cnt_t data_tail_q;
  data_cnt_t data_used;
  logic      beat_drop;
  logic      beat_take;
  logic      beat_store;
  logic      beat_first;
  slot_t     data_next_slot;
  slot_t     data_cur_slot;
  slot_t     data_slot;

  assign data_used = data_tail_q - data_head_q;
  assign beat_drop = flush_hits(flush_i, beat_i.rob_id);
  assign beat_first = beat_i.beat == '0;
  assign data_next_slot = slot_at(data_n_q);
  assign data_cur_slot = slot_at(data_n_q - slot_cnt_t'(1));
  assign data_slot = beat_first ? data_next_slot : data_cur_slot;

  // A first beat waits for its header, whose vl and mask place the poison
  // of every beat
  assign beat_ready_o = beat_drop || (data_used != data_cnt_t'(StBeats)
                                      && (!beat_first || data_n_q < hdr_n_q));
  assign beat_take = beat_valid_i && beat_ready_o;
  assign beat_store = beat_take && !beat_drop;

  // --------------------------------------------------------------------------
  // Beat records
  // --------------------------------------------------------------------------

  // A beat belongs to the next store without data (data_next_slot) or to
  // the store whose data is arriving (data_cur_slot). The header fields that
  // place its poison are held in a register for each, so the beat index
  // picks one of two results and never selects a slot. The registers move
  // with data_n_q in the Pointers section.
  typedef struct packed {
    eew_e                 eew;
    vl_t                  vl;
    elem_idx_t            vstart;
    logic                 masked;
    logic [MaskSlotW-1:0] mask_slot;
    logic [BeatIdxW-1:0]  field_mask;
  } beat_info_t;

  beat_info_t data_next_info_q;
  beat_info_t data_cur_info_q;

  // field_mask keeps the beat index of a segment store within its field
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic beat_info_t beat_fields(st_info_t info);
    beat_info_t fields;
    fields.eew        = info.eew;
    fields.vl         = info.vl;
    fields.vstart     = info.vstart;
    fields.masked     = info.masked;
    fields.mask_slot  = info.mask_ptr[MaskSlotW-1:0];
    fields.field_mask = (info.nf != '0) ? BeatIdxW'((1 << info.field_shift) - 1) : '1;
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Poison of a beat
  // --------------------------------------------------------------------------

  // The lowest active element with a byte in a poisoned word faults with
  // cause 19, and only the elements below it are written. It is found for
  // both stores and the beat index selects at the end. A first beat has
  // index 0 in its field, so its active bytes depend on registers only.
  logic       [BeatIdxW-1:0] field_beat;
  byte_mask_t                next_active;
  byte_mask_t                cur_active;
  byte_mask_t                next_hit;
  byte_mask_t                cur_hit;
  vl_t                       next_elem;
  vl_t                       cur_elem;
  logic                      poison_any;
  vl_t                       poison_elem;

  assign field_beat = beat_i.beat & data_cur_info_q.field_mask;

  always_comb begin
    next_active = beat_active(
      '0,
      data_next_info_q.eew,
      vl_t'(data_next_info_q.vstart),
      data_next_info_q.vl,
      data_next_info_q.masked,
      mask_q[data_next_info_q.mask_slot]
    );
    cur_active = beat_active(
      field_beat,
      data_cur_info_q.eew,
      vl_t'(data_cur_info_q.vstart),
      data_cur_info_q.vl,
      data_cur_info_q.masked,
      mask_q[data_cur_info_q.mask_slot]
    );
    for (int unsigned x = 0; x < BeatBytes; x++) begin
      next_hit[x] = next_active[x] && beat_i.poison[x/8];
      cur_hit[x]  = cur_active[x] && beat_i.poison[x/8];
    end
    next_elem = '0;
    cur_elem  = '0;
    for (int x = BeatBytes - 1; x >= 0; x--) begin
      if (next_hit[x]) begin
        next_elem = byte_elem('0, data_next_info_q.eew, x);
      end
      if (cur_hit[x]) begin
        cur_elem = byte_elem(field_beat, data_cur_info_q.eew, x);
      end
    end
  end

  assign poison_any  = beat_first ? |next_hit : |cur_hit;
  assign poison_elem = beat_first ? next_elem : cur_elem;

  // Poison stage
  // The lowest poisoned element of a beat is registered first and merged
  // into its slot in the next cycle, which keeps the slot compare off the
  // beat input. The status of a store whose last beat is in the stage reads
  // the merged value.
  typedef struct packed {
    logic  valid;
    logic  first;
    slot_t slot;
    logic  hit;
    vl_t   elem;
  } poison_beat_t;

  poison_beat_t poison_beat_q;
  logic         poison_merge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poison_beat_q <= '0;
    end else begin
      poison_beat_q <= '{
          valid: beat_store,
          first: beat_first,
          slot: data_slot,
          hit: poison_any,
          elem: poison_elem
      };
    end
  end

  // Fields of a segment store arrive one after the other, so a later beat
  // can hold a lower segment
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic poison_lower(poison_beat_t beat, fault_t kept);
    return beat.valid && (beat.first || (beat.hit && (!kept.valid || beat.elem < kept.elem)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign poison_merge = poison_lower(poison_beat_q, poison_q[poison_beat_q.slot]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poison_q <= '0;
    end else if (poison_merge) begin
      poison_q[poison_beat_q.slot] <= '{
          valid: poison_beat_q.hit,
          cause: CauseHwError,
          elem: poison_beat_q.elem
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_done_q <= '0;
      data_cnt_q  <= '0;
    end else if (beat_store) begin
      if (beat_first) begin
        data_cnt_q[data_slot] <= 5'd1;
      end else begin
        data_cnt_q[data_slot] <= data_cnt_q[data_cur_slot] + 5'd1;
      end
      data_done_q[data_slot] <= beat_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_store && beat_first) begin
      data_base_q[data_slot] <= data_tail_q;
      data_rob_q[data_slot]  <= beat_i.rob_id;
    end
  end

  logic [BufW-1:0] beat_code;

  for (genvar w = 0; w < NumLanes; w++) begin : gen_enc
    ncv_secded_enc u_enc (
        .data_i  (beat_i.data[64*w+:64]),
        .poison_i(beat_i.poison[w]),
        .code_o  (beat_code[CodeW*w+:CodeW])
    );
  end

  // Beats alternate between two banks, so a W beat gets both of its data
  // beats in one cycle whatever the order of the requests.
  logic [1:0][BufW-1:0] bank_data;
  logic                 rd_low_bank_q;

  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    logic [StBeatW-2:0] bank_rd_addr;

    logic [StBeatW-2:0] next_pos;

    assign next_pos     = data_rd_pos_i[StBeatW-1:1] + (StBeatW - 1)'(data_rd_pos_i[0]);
    assign bank_rd_addr = (data_rd_pos_i[0] == 1'(bank)) ? data_rd_pos_i[StBeatW-1:1] : next_pos;

    ncv_ram_1r1w #(
        .Depth(StBeats / 2),
        .Width(BufW)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (data_rd_en_i),
        .rd_addr_i(bank_rd_addr),
        .rd_data_o(bank_data[bank]),
        .wr_en_i  (beat_store && data_tail_q[0] == 1'(bank)),
        .wr_addr_i(data_tail_q[StBeatW-1:1]),
        .wr_data_i(beat_code)
    );
  end

  always_ff @(posedge clk_i) begin
    if (data_rd_en_i) begin
      rd_low_bank_q <= data_rd_pos_i[0];
    end
  end

  assign data_rd_o[0] = bank_data[rd_low_bank_q];
  assign data_rd_o[1] = bank_data[!rd_low_bank_q];

  // ==========================================================================
  // Status
  // ==========================================================================

  logic    stat_go;
  slot_t   stat_slot;
  logic    status_valid_q;
  status_t status_q;
  fault_t  stat_poison;
  fault_t  first_fault;

  assign stat_slot = slot_at(stat_n_q);

  // An address fault wins over poison at the same element
  always_comb begin
    stat_poison = poison_q[stat_slot];
    if (poison_beat_q.slot == stat_slot && poison_lower(poison_beat_q, stat_poison)) begin
      stat_poison = '{valid: poison_beat_q.hit, cause: CauseHwError, elem: poison_beat_q.elem};
    end
    first_fault = fault_q[stat_slot];
    if (stat_poison.valid && (!first_fault.valid || stat_poison.elem < first_fault.elem)) begin
      first_fault = stat_poison;
    end
  end
  assign stat_go   = stat_n_q < hdr_n_q && stat_n_q < data_n_q && last_seen_q[stat_slot]
                     && data_done_q[stat_slot] && !flush_hits(
      flush_i, info_q[stat_slot].rob_id
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_valid_q <= 1'b0;
    end else begin
      status_valid_q <= stat_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stat_go) begin
      status_q          <= '0;
      status_q.rob_id   <= info_q[stat_slot].rob_id;
      status_q.exc      <= first_fault.valid;
      status_q.cause    <= first_fault.valid ? first_fault.cause : CauseNone;
      status_q.exc_elem <= elem_idx_t'(first_fault.elem);
    end
  end

  // The write limit is final once the status leaves, well before commit
  vl_t [StSlots-1:0] lim_q;

  always_ff @(posedge clk_i) begin
    if (stat_go) begin
      lim_q[stat_slot] <= (first_fault.valid && first_fault.elem < info_q[stat_slot].vl)
                          ? first_fault.elem : info_q[stat_slot].vl;
    end
  end

  assign status_valid_o = status_valid_q && !flush_hits(flush_i, status_q.rob_id);
  assign status_o       = status_q;

  // ==========================================================================
  // Drain
  // ==========================================================================

  typedef struct packed {
    logic  valid;
    slot_t slot;
    logic  last;
  } aq_read_t;

  slot_t          drain_slot;
  aq_cnt_t        drain_idx_q;
  logic           drain_empty;
  logic           drain_last;
  aq_read_t       aq_read_q;
  logic           job_push;
  logic           job_push_ready;
  logic           job_pop_valid;
  st_job_t        job_head;
  logic     [1:0] job_count;

  assign drain_slot = slot_at(drain_n_q);
  assign drain_empty = drain_n_q < commit_n_q && aq_count_q[drain_slot] == '0;
  assign drain_last = drain_idx_q + aq_cnt_t'(1) == aq_count_q[drain_slot];
  assign aq_rd_en    = drain_n_q < commit_n_q && !drain_empty
                       && (2'(job_count) + 2'(aq_read_q.valid) < 2'd2);
  assign job_push = aq_read_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_idx_q <= '0;
      aq_read_q   <= '0;
    end else begin
      aq_read_q <= '{valid: aq_rd_en, slot: drain_slot, last: drain_last};
      if (aq_rd_en) begin
        drain_idx_q <= drain_last ? '0 : drain_idx_q + aq_cnt_t'(1);
      end
    end
  end

  ncv_fifo #(
      .Depth(2),
      .T    (st_job_t)
  ) u_jobs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(job_push),
      .push_ready_o(job_push_ready),
      .push_data_i(
      '{
          slot: st_slot_t'(aq_read_q.slot),
          block: aq_rd.block,
          beats_m1: aq_rd.beats_m1,
          vbeat: aq_rd.vbeat,
          walk: aq_rd.walk,
          last: aq_read_q.last
      }
      ),
      .pop_valid_o(job_pop_valid),
      .pop_ready_i(job_ready_i),
      .pop_data_o(job_head),
      .count_o(job_count)
  );

  assign job_valid_o = job_pop_valid;
  assign job_o       = job_head;

  // A slot's jobs have all left once the drain is past it and no job of it
  // waits in the read or the queue
  logic [StSlots-1:0] jobs_left;

  always_comb begin
    for (int s = 0; s < StSlots; s++) begin
      jobs_left[s] = !(aq_read_q.valid && aq_read_q.slot == slot_t'(s))
                     && !(job_pop_valid && slot_t'(job_head.slot) == slot_t'(s))
                     && !(job_count == 2'd2);
    end
  end

  // --------------------------------------------------------------------------
  // Data and slot release
  // --------------------------------------------------------------------------

  slot_t free_slot;
  logic  data_free;
  logic  head_free;

  assign free_slot = slot_at(free_n_q);
  assign data_free = free_n_q < drain_n_q && jobs_left[free_slot] && !w_busy_i[free_slot];
  assign head_free = free_n_q != '0 && !b_busy_i[head_q] && !w_busy_i[head_q];

  // ==========================================================================
  // Pointers
  // ==========================================================================

  logic      drain_step;
  data_cnt_t data_freed;
  slot_cnt_t head_step;

  assign drain_step = drain_empty || (aq_rd_en && drain_last);
  assign head_step  = slot_cnt_t'(head_free);
  assign data_freed = data_free ? data_cnt_t'(data_cnt_q[free_slot]) : '0;

  // A flush keeps the entries and beats of the surviving stores. Both are
  // appended in store order, so they end where the oldest flushed store
  // starts. A flush always reaches a store with a header, but not always
  // one with data.
  //
  // The address queue count is kept in a register, because req_ready_o is
  // taken from it. Each slot holds the count that a flush from its store
  // would leave, which is the number of entries ahead of the store's first
  // one, and counts down with the drain. The data buffer keeps its tail
  // instead, and a flush moves the tail back to the store's first beat.
  aq_cnt_t   [StSlots-1:0] aq_keep_next;
  aq_cnt_t                 aq_kept;
  data_cnt_t               data_kept;
  mask_ptr_t               mask_kept;

  always_comb begin
    aq_kept   = '0;
    data_kept = '0;
    mask_kept = '0;
    for (int s = 0; s < StSlots; s++) begin
      aq_keep_next[s] = aq_keep_q[s] - aq_cnt_t'(aq_rd_en);
      aq_kept |= flush_first[s] ? aq_keep_next[s] : '0;
      data_kept |= flush_first[s] ? data_base_q[s] : '0;
      mask_kept |= flush_first[s] ? info_q[s].mask_ptr : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    aq_keep_q <= aq_keep_next;
    if (hdr_take) begin
      aq_keep_q[slot_at(hdr_n_q)] <= aq_used_q - aq_cnt_t'(aq_rd_en);
    end
  end

  // A flush cuts a count back to flush_rel when the count, after its step,
  // passes the oldest flushed slot. The compare is made on every slot ahead
  // of the flush and selected with it.
  logic [StSlots-1:0] stat_live;
  logic [StSlots-1:0] hdr_at;
  logic [StSlots-1:0] data_at;
  logic [StSlots-1:0] stat_at;
  logic               data_start;
  logic               hdr_cut;
  logic               data_cut;
  logic               stat_cut;
  logic               flush_mask;

  always_comb begin
    for (int s = 0; s < StSlots; s++) begin
      stat_live[s] = slot_rel[s] < stat_n_q;
      hdr_at[s]    = slot_rel[s] == hdr_n_q;
      data_at[s]   = slot_rel[s] == data_n_q;
      stat_at[s]   = slot_rel[s] == stat_n_q;
    end
  end

  assign data_start = beat_store && beat_first;
  assign hdr_cut    = |(flush_first & (hdr_live | (hdr_at & {StSlots{hdr_take}})));
  assign data_cut   = |(flush_first & (data_live | (data_at & {StSlots{data_start}})));
  assign stat_cut   = |(flush_first & (stat_live | (stat_at & {StSlots{stat_go}})));
  assign flush_mask = |(flush_first & hdr_live);

  // Mask slots are a ring in store order, freed with the store's slot. A
  // flush returns the tail to the pointer of the oldest flushed header.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_head_q <= '0;
      mask_tail_q <= '0;
    end else begin
      mask_head_q <= mask_head_q + mask_ptr_t'(head_free && info_q[head_q].masked);
      if (flush_mask) begin
        mask_tail_q <= mask_kept;
      end else if (hdr_take && hdr_i.masked) begin
        mask_tail_q <= mask_tail_q + mask_ptr_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      hdr_n_q     <= '0;
      data_n_q    <= '0;
      stat_n_q    <= '0;
      commit_n_q  <= '0;
      drain_n_q   <= '0;
      free_n_q    <= '0;
      aq_head_q   <= '0;
      aq_used_q   <= '0;
      data_head_q <= '0;
      data_tail_q <= '0;
    end else begin
      head_q <= head_q + slot_t'(head_step);
      hdr_n_q <= (hdr_cut ? flush_rel : hdr_n_q + slot_cnt_t'(hdr_take)) - head_step;
      data_n_q <= (data_cut ? flush_rel : data_n_q + slot_cnt_t'(data_start)) - head_step;
      stat_n_q <= (stat_cut ? flush_rel : stat_n_q + slot_cnt_t'(stat_go)) - head_step;
      commit_n_q <= commit_n_q + slot_cnt_t'(commit_store) - head_step;
      drain_n_q <= drain_n_q + slot_cnt_t'(drain_step) - head_step;
      free_n_q <= free_n_q + slot_cnt_t'(data_free) - head_step;

      aq_head_q <= aq_head_q + aq_cnt_t'(aq_rd_en);
      aq_used_q <= (st_flush ? aq_kept : aq_used_q - aq_cnt_t'(aq_rd_en))
                   + aq_cnt_t'(req_take && req_entry);

      data_head_q <= data_head_q + data_freed;
      data_tail_q <= ((st_flush && flush_data) ? data_kept : data_tail_q) + data_cnt_t'(beat_store);
    end
  end

  // Beat records
  // The next store's record follows data_n_q, and a header taken for that
  // slot in the same cycle is forwarded. A flush that cuts data_n_q cuts
  // hdr_n_q to the same slot, which leaves the next store without a header
  // and makes the store ahead of the oldest flushed one current.
  beat_info_t hdr_beat_info;
  beat_info_t next_stay;
  beat_info_t next_step;
  beat_info_t cur_cut;

  assign hdr_beat_info = beat_fields(hdr_info);

  always_comb begin
    next_stay = data_next_info_q;
    if (hdr_take && hdr_n_q == data_n_q) begin
      next_stay = hdr_beat_info;
    end

    next_step = beat_fields(info_q[slot_at(data_n_q+slot_cnt_t'(1))]);
    if (hdr_take && hdr_n_q == data_n_q + slot_cnt_t'(1)) begin
      next_step = hdr_beat_info;
    end

    cur_cut = '0;
    for (int s = 0; s < StSlots; s++) begin
      cur_cut |= flush_first[s] ? beat_fields(info_q[slot_t'(s-1)]) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    data_next_info_q <= data_start ? next_step : next_stay;
    if (data_cut) begin
      data_cur_info_q <= cur_cut;
    end else if (data_start) begin
      data_cur_info_q <= data_next_info_q;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign mask_o = mask_q;

  always_comb begin
    for (int s = 0; s < StSlots; s++) begin
      info_o[s]      = info_q[s];
      data_base_o[s] = StBeatW'(data_base_q[s]);
      lim_o[s]       = lim_q[s];
    end
  end

  // Loads wait on every store still in the table whose written range meets
  // theirs. The range is the bounding range of the store's bursts. A load
  // burst stays inside its 128-byte region, so its last block is formed
  // without a carry out of the two low bits.
  logic [BlockW-1:0] load_last;
  logic              load_hit;
  logic              load_hold_q;

  assign load_last = {load_block_i[BlockW-1:2], load_block_i[1:0] + load_beats_m1_i};

  // range_live_o depends on registered state only
  always_comb begin
    range_live_o = 1'b0;
    load_hit     = 1'b0;
    for (int s = 0; s < StSlots; s++) begin
      if (slot_rel[s] < hdr_n_q && range_q[s]) begin
        range_live_o = 1'b1;
        if (load_block_i < hi_q[s] && lo_q[s] <= load_last) begin
          load_hit = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_hold_q <= 1'b0;
    end else begin
      load_hold_q <= load_hit;
    end
  end

  assign load_hold_o = load_hold_q;

  assign idle_o = commit_n_q == '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_commit_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_i.valid && commit_i.is_store |->
      commit_n_q < stat_n_q && info_q[slot_at(
      commit_n_q
  )].rob_id == commit_i.rob_id)
  else $error("store committed before its status or out of order");

  a_req_has_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> hdr_n_q != '0 && info_q[cur_slot].rob_id == req_i.rob_id)
  else $error("store request without its header");

  a_beat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_store && beat_i.beat != '0 |->
      data_n_q != '0 && data_rob_q[data_slot] == beat_i.rob_id
      && 5'(beat_i.beat) == data_cnt_q[data_slot] && !data_done_q[data_slot])
  else $error("store data beat out of order");

  a_flush_uncommitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_flush |-> flush_rel >= commit_n_q)
  else $error("flush reached a committed store");

  a_prefix_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_n_q <= drain_n_q && drain_n_q <= commit_n_q && commit_n_q <= stat_n_q
      && stat_n_q <= hdr_n_q && stat_n_q <= data_n_q)
  else $error("store slot counters out of order");

  a_data_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_used <= data_cnt_t'(StBeats))
  else $error("store data buffer overflow");

  a_aq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aq_used_q <= aq_cnt_t'(AqDepth))
  else $error("store address queue overflow");

  a_data_after_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_n_q <= hdr_n_q)
  else $error("store data ahead of its header");

  a_mask_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mask_tail_q - mask_head_q <= mask_ptr_t'(MaskSlots))
  else $error("store mask slots over-allocated");

  a_job_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_push |-> job_push_ready)
  else $error("drain job queue overflow");

  a_cur_info :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> cur_info_q == info_q[cur_slot])
  else $error("current store record differs from its slot");

  a_poison_before_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      poison_merge |-> slot_rel[poison_beat_q.slot] >= stat_n_q)
  else $error("poison merged into a store whose status has left");

  a_flush_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_flush |-> flush_rel < hdr_n_q)
  else $error("flush reached no store header");

  // Beat records against their slots
  beat_info_t next_slot_fields;
  beat_info_t cur_slot_fields;

  assign next_slot_fields = beat_fields(info_q[data_next_slot]);
  assign cur_slot_fields  = beat_fields(info_q[data_cur_slot]);

  a_beat_next_info :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_n_q < hdr_n_q |-> data_next_info_q == next_slot_fields)
  else $error("record of the next store for data differs from its slot");

  a_beat_cur_info :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_n_q != '0 |-> data_cur_info_q == cur_slot_fields)
  else $error("record of the store taking data differs from its slot");

  a_first_beat_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_store && beat_i.beat == '0 |-> info_q[data_slot].rob_id == beat_i.rob_id)
  else $error("first data beat of a store other than the next header");

  // First entry of each store, written with its header
  aq_cnt_t [StSlots-1:0] aq_start_q;

  always_ff @(posedge clk_i) begin
    if (hdr_take) begin
      aq_start_q[slot_at(hdr_n_q)] <= aq_tail;
    end
  end

  // Flush search by scan
  // The oldest flushed store is found again by a scan in program order from
  // the head, and the one-hot select, the values it picks and the cuts of
  // the counts must agree with it. Two stores reached apart would set two
  // bits of flush_first.
  slot_cnt_t commit_bound;
  slot_cnt_t flush_rel_scan;
  logic      flush_scan;
  logic      flush_data_scan;
  slot_t     flush_slot_scan;
  logic      hdr_cut_scan;
  logic      data_cut_scan;
  logic      stat_cut_scan;
  logic      mask_cut_scan;

  always_comb begin
    commit_bound    = commit_n_q + slot_cnt_t'(commit_store);
    flush_rel_scan  = '0;
    flush_scan      = 1'b0;
    flush_data_scan = 1'b0;
    for (int i = StSlots - 1; i >= 0; i--) begin
      automatic slot_cnt_t rel = slot_cnt_t'(i);
      automatic slot_t slot = slot_at(rel);
      if (rel >= commit_bound && ((rel < hdr_n_q && hdr_hit[slot])
                                  || (rel < data_n_q && data_hit[slot]))) begin
        flush_rel_scan = rel;
        flush_scan     = 1'b1;
        if (rel < data_n_q) begin
          flush_data_scan = 1'b1;
        end
      end
    end
    flush_slot_scan = slot_at(flush_rel_scan);
    hdr_cut_scan    = flush_scan && hdr_n_q + slot_cnt_t'(hdr_take) > flush_rel_scan;
    data_cut_scan   = flush_scan && data_n_q + slot_cnt_t'(data_start) > flush_rel_scan;
    stat_cut_scan   = flush_scan && stat_n_q + slot_cnt_t'(stat_go) > flush_rel_scan;
    mask_cut_scan   = flush_scan && hdr_n_q > flush_rel_scan;
  end

  a_flush_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(flush_first))
  else $error("flush select has more than one slot");

  a_flush_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      st_flush == flush_scan && flush_data == flush_data_scan)
  else $error("flush found where the scan in program order finds none, or the reverse");

  a_flush_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      st_flush |-> flush_first[flush_slot_scan] && flush_rel == flush_rel_scan
      && aq_kept == aq_start_q[flush_slot_scan] - aq_head_q - aq_cnt_t'(aq_rd_en)
      && (!flush_data || data_kept == data_base_q[flush_slot_scan]))
  else $error("flush selects another slot than the scan in program order");

  a_flush_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hdr_cut == hdr_cut_scan && data_cut == data_cut_scan && stat_cut == stat_cut_scan
      && flush_mask == mask_cut_scan
      && (!flush_mask || mask_kept == info_q[flush_slot_scan].mask_ptr))
  else $error("count cut at a flush differs from the scan in program order");

  // Entries and beats of the stores in the table
  // The address queue holds, from aq_head_q on, the entries not yet read of
  // the stores from the drain slot to the newest header, and the data buffer
  // holds, from data_head_q on, the beats of the stores from the free slot to
  // the newest with data. Each store starts where the one before it ends. A
  // flush rewinds both ends to the oldest flushed store, so these hold at
  // every flush as long as they hold before it.
  slot_t drain_at;
  slot_t free_at;
  slot_t hdr_last;
  slot_t data_last;

  assign drain_at  = slot_at(drain_n_q);
  assign free_at   = slot_at(free_n_q);
  assign hdr_last  = slot_at(hdr_n_q - slot_cnt_t'(1));
  assign data_last = slot_at(data_n_q - slot_cnt_t'(1));

  a_aq_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (drain_n_q < hdr_n_q)
      ? (aq_head_q == aq_start_q[drain_at] + drain_idx_q
         && aq_tail == aq_start_q[hdr_last] + aq_count_q[hdr_last])
      : aq_used_q == '0)
  else $error("address queue ends differ from the drain slot and the newest header");

  a_data_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (free_n_q < data_n_q)
      ? (data_head_q == data_base_q[free_at]
         && data_tail_q == data_base_q[data_last] + data_cnt_t'(data_cnt_q[data_last]))
      : data_used == '0)
  else $error("data buffer ends differ from the free slot and the newest store with data");

  // Sums over the slots
  // The address queue and data buffer counts equal the entries and beats
  // of the stores they hold, summed over the slots. At a flush, the entries
  // and beats kept by the positional count equal the sum over the stores
  // older than the oldest flushed one. A slot whose count or start differs
  // from its store fires here even where the two ends still agree.
  aq_cnt_t   slot_aq_sum;
  aq_cnt_t   slot_aq_kept;
  data_cnt_t slot_data_sum;
  data_cnt_t slot_data_kept;

  always_comb begin
    slot_aq_sum    = '0;
    slot_aq_kept   = '0;
    slot_data_sum  = '0;
    slot_data_kept = '0;
    for (int s = 0; s < StSlots; s++) begin
      if (slot_rel[s] >= drain_n_q && slot_rel[s] < hdr_n_q) begin
        slot_aq_sum = slot_aq_sum + aq_count_q[s];
        if (slot_rel[s] < flush_rel) begin
          slot_aq_kept = slot_aq_kept + aq_count_q[s];
        end
      end
      if (slot_rel[s] >= free_n_q && slot_rel[s] < data_n_q) begin
        slot_data_sum = slot_data_sum + data_cnt_t'(data_cnt_q[s]);
        if (slot_rel[s] < flush_rel) begin
          slot_data_kept = slot_data_kept + data_cnt_t'(data_cnt_q[s]);
        end
      end
    end
  end

  a_aq_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aq_used_q + drain_idx_q == slot_aq_sum)
  else $error("address queue count differs from the sum over the slots");

  a_data_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_used == slot_data_sum)
  else $error("data buffer count differs from the sum over the slots");

  a_flush_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      st_flush |-> aq_kept + aq_cnt_t'(aq_rd_en) + drain_idx_q == slot_aq_kept
      && (!flush_data || data_kept - data_head_q == slot_data_kept))
  else $error("entries or beats kept at a flush differ from the sum over the slots");

  for (genvar s = 0; s < StSlots; s++) begin : g_rel_check
    a_slot_rel :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_rel[s] < slot_cnt_t'(StSlots) && slot_at(
        slot_rel[s]
    ) == slot_t'(s))
    else $error("slot distance to the head out of the ring");

    a_aq_keep :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_rel[s] < hdr_n_q |-> aq_keep_q[s] == aq_start_q[s] - aq_head_q)
    else $error("address queue count kept for slot %0d differs from its first entry", s);

    a_aq_contiguous :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_rel[s] >= drain_n_q && slot_rel[s] + slot_cnt_t'(1) < hdr_n_q |->
        aq_start_q[slot_t'(s+1)] == aq_start_q[s] + aq_count_q[s])
    else $error("address queue entries of slot %0d and the next store not adjacent", s);

    a_data_contiguous :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_rel[s] >= free_n_q && slot_rel[s] + slot_cnt_t'(1) < data_n_q |->
        data_base_q[slot_t'(s+1)] == data_base_q[s] + data_cnt_t'(data_cnt_q[s]))
    else $error("data beats of slot %0d and the next store not adjacent", s);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

// ============================================================================
// ncv_mem_pkg.sv
// Memory engine sizes and element activity helpers
// ============================================================================

package ncv_mem_pkg;

  import ncv_pkg::*;

  // The table depths, buffer sizes and ID counts come from each module's
  // Cfg. Record fields that hold a load row or a store slot are as wide as
  // the default configuration, and a reduced instance leaves their upper
  // bits zero. Only masked accesses need a mask, so masks sit in smaller
  // side tables.
  localparam int unsigned MaskSlots = 8;
  localparam int unsigned MaskSlotW = $clog2(MaskSlots);
  localparam int unsigned BlockW = PaddrW - 5;
  localparam int unsigned WordsBeat = NumLanes;
  localparam int unsigned CodeW = 72;
  localparam int unsigned BufW = WordsBeat * CodeW;
  localparam int unsigned GroupBytes = MaxGroup * Vlen / 8;

  typedef logic [BeatBytes-1:0] byte_mask_t;

  // --------------------------------------------------------------------------
  // Element activity per byte
  // --------------------------------------------------------------------------

  // Mask bits of the elements held by one data-group beat, one per element
  // from the bottom
  function automatic logic [BeatBytes-1:0] beat_mask_bits(logic [BeatIdxW-1:0] beat, eew_e eew,
                                                          logic [Vlen-1:0] mask);
    logic [BeatBytes-1:0] bits;
    bits = '0;
    case (eew)
      Ew8:     bits = mask[32*beat+:32];
      Ew16:    bits = 32'(mask[16*beat+:16]);
      Ew32:    bits = 32'(mask[8*beat+:8]);
      default: bits = 32'(mask[4*beat+:4]);
    endcase
    return bits;
  endfunction

  // Element index of byte x of a data-group beat. Only the low five bits of
  // x are used.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vl_t byte_elem(logic [BeatIdxW-1:0] beat, eew_e eew, int unsigned x);
    vl_t byte_index;
    byte_index = vl_t'({beat, x[4:0]});
    return byte_index >> eew;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bytes of one data-group beat whose element lies in [lo, hi) and, when
  // masked, has its mask bit set
  function automatic byte_mask_t beat_active(logic [BeatIdxW-1:0] beat, eew_e eew, vl_t lo, vl_t hi,
                                             logic masked, logic [Vlen-1:0] mask);
    logic       [BeatBytes-1:0] bits;
    byte_mask_t                 active;
    vl_t                        elem;
    bits = beat_mask_bits(beat, eew, mask);
    for (int unsigned x = 0; x < BeatBytes; x++) begin
      elem      = byte_elem(beat, eew, x);
      active[x] = (elem >= lo) && (elem < hi) && (!masked || bits[x>>eew]);
    end
    return active;
  endfunction

  // Bytes of a 128-byte region written by a burst, limited to the store's
  // byte window [lo, hi) of the data group
  function automatic logic [127:0] region_bytes(logic [1:0] first_beat, logic [2:0] beats,
                                                logic signed [12:0] reg_offset,
                                                logic signed [12:0] lo, logic signed [12:0] hi);
    logic signed [ 13:0] start_byte;
    logic signed [ 13:0] end_byte;
    logic signed [ 13:0] win_start;
    logic signed [ 13:0] win_end;
    logic        [127:0] bytes;
    start_byte = 14'({first_beat, 5'd0});
    end_byte   = start_byte + 14'({beats, 5'd0});
    win_start  = start_byte + 14'(lo) - 14'(reg_offset);
    win_end    = start_byte + 14'(hi) - 14'(reg_offset);
    if (win_start > start_byte) start_byte = win_start;
    if (win_end < end_byte) end_byte = win_end;
    for (int unsigned x = 0; x < 128; x++) begin
      bytes[x] = (14'(x) >= start_byte) && (14'(x) < end_byte);
    end
    return bytes;
  endfunction

  // --------------------------------------------------------------------------
  // Strided element walk
  // --------------------------------------------------------------------------

  // Start of element e within its block, from the base offset and the low
  // stride bits
  function automatic logic [4:0] walk_pos(logic [4:0] base_offset, logic [4:0] elem_low,
                                          logic [4:0] stride_low);
    logic [4:0] product;
    product = elem_low * stride_low;
    return base_offset + product;
  endfunction

  // --------------------------------------------------------------------------
  // Load read-out records
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic       valid;
    exc_cause_e cause;
    vl_t        elem;
  } ld_fault_t;

  // One load table entry. A segment load (nf above zero, not whole
  // register) fills field f into registers f << reg_shift on. gather_bank
  // is the element table bank of an indexed load.
  typedef struct packed {
    rob_id_t                              rob_id;
    unit_kind_e                           kind;
    eew_e                                 eew;
    vl_t                                  vl;
    elem_idx_t                            vstart;
    logic                                 masked;
    logic                                 vta;
    logic                                 vma;
    logic                                 vd_read;
    logic [3:0]                           nregs;
    preg_t [MaxGroup-1:0]                 vd_preg;
    preg_t [MaxGroup-1:0]                 vd_old_preg;
    logic [4:0]                           base_offset;
    logic [$clog2(NcvCfg.load_beats)-1:0] first_row;
    logic [5:0]                           first_beat;
    logic [6:0]                           row_count;
    logic                                 strided;
    logic                                 indexed;
    logic                                 segment;
    logic                                 unit_segment;
    logic [2:0]                           nf;
    logic [1:0]                           reg_shift;
    logic                                 gather_bank;
    logic [6:0]                           stride_low;
    logic                                 stride_small;
    logic [MaskSlotW:0]                   mask_ptr;
  } ld_info_t;

  typedef struct packed {
    beat_t      data;
    lane_mask_t poison;
    rob_id_t    rob_id;
  } old_beat_t;

  // One destination beat on its way from the read-out select to the merge.
  // A strided beat arrives assembled in data and data_poison. k counts the
  // beats of the load, and ek is the beat within its field, which differs
  // for segment loads.
  typedef struct packed {
    rob_id_t                              rob_id;
    logic                                 last;
    logic                                 first;
    logic [BeatIdxW-1:0]                  k;
    logic [BeatIdxW-1:0]                  ek;
    eew_e                                 eew;
    preg_t                                preg;
    logic [4:0]                           base_offset;
    logic                                 low_bank;
    logic                                 fill0;
    logic                                 fill1;
    logic                                 count0;
    logic [$clog2(NcvCfg.load_beats)-1:0] row0;
    byte_mask_t                           sel_load;
    byte_mask_t                           sel_ones;
    old_beat_t                            old;
    ld_fault_t                            fault;
    unit_kind_e                           kind;
    logic                                 vd_read;
    logic                                 gathered;
    beat_t                                data;
    byte_mask_t                           data_poison;
  } ld_beat_t;

  // --------------------------------------------------------------------------
  // Store side records
  // --------------------------------------------------------------------------

  // How the write engine forms the W beats of a store. A plain unit-stride
  // store shifts whole data beats. Every other form is walked one field
  // element per cycle.
  typedef enum logic [1:0] {
    StUnit,
    StStrided,
    StIndexed,
    StSegUnit
  } st_walk_e;

  // Store slot as held in a drain job, at the depth of the default
  // configuration
  typedef logic [$clog2(NcvCfg.rob_entries)-1:0] st_slot_t;

  // Segment forms hold field f of the data in beats f << field_shift on.
  // Other forms have one field.
  typedef struct packed {
    rob_id_t            rob_id;
    eew_e               eew;
    vl_t                vl;
    elem_idx_t          vstart;
    logic               masked;
    logic [3:0]         nregs;
    logic [4:0]         base_offset;
    st_walk_e           walk;
    logic [2:0]         nf;
    logic [1:0]         field_shift;
    logic [6:0]         stride_low;
    logic               stride_small;
    logic [MaskSlotW:0] mask_ptr;
  } st_info_t;

  // Where a walked job starts: segment (or element) elem, its field field,
  // and start, the byte of the segment's start relative to byte 0 of the
  // job's first beat (negative for a later piece of the segment)
  typedef struct packed {
    elem_idx_t         elem;
    logic [2:0]        field;
    logic signed [7:0] start;
  } st_walk_t;

  // Address queue entry of one store burst. Unit-stride entries keep the
  // burst length and first window beat, walked ones where their walk starts.
  typedef struct packed {
    logic [BlockW-1:0] block;
    logic [1:0]        beats_m1;
    logic [4:0]        vbeat;
    st_walk_t          walk;
  } st_aq_entry_t;

  // One AW burst of a committed store. vbeat is the burst's first beat in
  // the aligned virtual window. Walked forms name their first field element
  // in walk.
  typedef struct packed {
    st_slot_t          slot;
    logic [BlockW-1:0] block;
    logic [1:0]        beats_m1;
    logic [4:0]        vbeat;
    st_walk_t          walk;
    logic              last;
  } st_job_t;

  // First field of a segment with a byte at or past byte 0 of a block, for
  // a segment starting at start relative to that block
  function automatic logic [2:0] first_field(logic signed [7:0] start, eew_e eew);
    logic [7:0] span;
    span = 8'(-start);
    return (start < 0) ? 3'(span >> eew) : 3'd0;
  endfunction

  // Segment index of a data byte k below 512 as (k * recip) >> 11, exact for
  // one to eight fields
  localparam logic [7:0][11:0] SegRecip = {
    12'd256, 12'd293, 12'd342, 12'd410, 12'd512, 12'd683, 12'd1024, 12'd2048
  };

endpackage

// ============================================================================
// ncv_mem_pkg.sv
// Memory engine sizes and element activity helpers
// ============================================================================

package ncv_mem_pkg;

  import ncv_pkg::*;

  localparam int unsigned LdSlots = 8;
  localparam int unsigned LdSlotW = $clog2(LdSlots);
  localparam int unsigned StSlots = 8;
  localparam int unsigned StSlotW = $clog2(StSlots);
  localparam int unsigned StBeats = NcvCfg.store_beats;
  localparam int unsigned StBeatW = $clog2(StBeats);
  localparam int unsigned AqDepth = NcvCfg.store_addr_entries;
  localparam int unsigned AqW = $clog2(AqDepth);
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

  // Element index of byte x of a data-group beat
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
  // Store side records
  // --------------------------------------------------------------------------

  typedef struct packed {
    rob_id_t    rob_id;
    eew_e       eew;
    vl_t        vl;
    elem_idx_t  vstart;
    logic       masked;
    logic [3:0] nregs;
    logic [4:0] base_offset;
  } st_info_t;

  // One AW burst of a committed store. vbeat is the burst's first beat in
  // the aligned virtual window.
  typedef struct packed {
    logic [StSlotW-1:0] slot;
    logic [BlockW-1:0]  block;
    logic [1:0]         beats_m1;
    logic [4:0]         vbeat;
    logic               last;
  } st_job_t;

endpackage

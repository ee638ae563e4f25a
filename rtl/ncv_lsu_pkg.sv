// ============================================================================
// ncv_lsu_pkg.sv
// Types between the address unit and the memory engines
// ============================================================================

package ncv_lsu_pkg;

  import ncv_pkg::*;

  // verilog_format: off
  localparam int unsigned LdRows     = NcvCfg.load_beats;
  localparam int unsigned LdRowW     = $clog2(LdRows);
  localparam int unsigned RegOffsetW = 12;
  // verilog_format: on

  // Bytes of one element, or of one segment of a segment access (1 to 64)
  typedef logic [6:0] seg_size_t;

  // 32-byte blocks that a run of size bytes at block offset offset touches
  function automatic logic [1:0] piece_pieces(logic [4:0] offset, seg_size_t size);
    return 2'((7'(offset) + size - 7'd1) >> 5) + 2'd1;
  endfunction

  // Sent once per memory instruction, before its first request. base_offset
  // is the virtual base address modulo 32. Load rows hold the beats from
  // beat first_beat of the aligned virtual window on, so data-group byte b
  // lies in row first_row + ((b + base_offset) >> 5) - first_beat when that
  // relative row is below row_count. mask is v0 for masked forms and all
  // ones otherwise. Strided and indexed forms leave first_beat and row_count
  // at zero. Strided forms send the low stride bits, with stride_small set
  // when the stride lies in [-64, 63], so that stride_low holds it exactly,
  // and consecutive elements may share a request. It is clear for a stride
  // whose elements overlap (smaller in magnitude than the element or
  // segment) unless rs2 is x0, so every such element gets its own request.
  // A segment access (nf above zero, not whole-register) moves segments of
  // nf + 1 fields of EEW bytes, and its element index counts segments. For a
  // unit-stride segment access the data group is the byte run in memory
  // order, segment after segment.
  typedef struct packed {
    rob_id_t              rob_id;
    logic                 is_store;
    mop_e                 mop;
    unit_kind_e           kind;
    logic [2:0]           nf;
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
    logic [Vlen-1:0]      mask;
    logic                 mask_poison;
    logic [4:0]           base_offset;
    logic [LdRowW-1:0]    first_row;
    logic [5:0]           first_beat;
    logic [6:0]           row_count;
    logic [6:0]           stride_low;
    logic                 stride_small;
  } lsu_insn_t;

  // One burst of up to four beats, in the order the elements were
  // generated. reg_offset is the data-group byte index of byte 0 of the
  // first beat (negative when the base is not aligned). A request with
  // fault set sends nothing to AXI, and its fault_elem is the element that
  // faults. A unit-stride fault for a poisoned mask bit takes no load rows
  // and may be followed by the body of the same burst, which accesses the
  // beats below the fault and takes the rows of the whole burst. skip marks
  // a burst without an active element.
  //
  // Strided and indexed requests are one beat at a block-aligned paddr with
  // a zero reg_offset. They name an element piece, the part of an element
  // (or segment) inside one 32-byte block: piece counts the blocks from the
  // element's first, and upper is set for every piece but the first. A
  // strided request holds the pieces from piece piece of elem_first on that
  // fall in its block. offset is the byte of elem_first's first block where
  // that element starts, so a later piece's bytes sit at block byte
  // offset + j - 32 * piece for element byte j. A strided request that
  // starts with piece 0 carries a zero offset.
  //
  // An indexed request is one piece, and offset gives where its element
  // starts in the element's first block. Pieces come in element order, except
  // that a piece parked on a TLB miss of an unordered access may come after
  // higher ones. A gather piece with skip, fault and shared clear reads its
  // block into a row of its own, taken when it was generated. A piece that
  // faults keeps such a row unfilled. A gather piece with shared set sends
  // no read and takes no row, because its block is the one read for row,
  // which a lower piece of the same access took. Ordered forms send every
  // piece only after all lower ones.
  //
  // A transfer stays valid and unchanged until it is taken. In a cycle
  // where a flush hits its instruction the memory engines take and drop it.
  typedef struct packed {
    rob_id_t                      rob_id;
    logic                         is_store;
    logic [PaddrW-1:0]            paddr;
    logic [1:0]                   beats_m1;
    logic signed [RegOffsetW-1:0] reg_offset;
    logic [LdRowW-1:0]            row;
    logic                         fault;
    exc_cause_e                   cause;
    elem_idx_t                    fault_elem;
    logic                         skip;
    logic                         last;
    elem_idx_t                    elem_first;
    logic                         upper;
    logic [4:0]                   offset;
    logic                         shared;
    logic [1:0]                   piece;
  } lsu_req_t;

  // Transfer on the address unit to memory engine channel
  typedef struct packed {
    logic      is_insn;
    lsu_insn_t insn;
    lsu_req_t  req;
  } lsu_xfer_t;

  // Memory engines to address unit. Load rows are a ring. The address unit
  // allocates from row_tail when it generates a load burst, with alloc_valid
  // and alloc_count on its side of the channel, and the memory engines
  // advance the head as the read-out finishes and roll the tail back on a
  // flush.
  typedef struct packed {
    logic [LdRowW:0]   rows_free;
    logic [LdRowW-1:0] row_tail;
  } lsu_rsp_t;

endpackage

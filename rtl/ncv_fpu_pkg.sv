// ============================================================================
// ncv_fpu_pkg.sv
// FP unit beat control and lane result types
// ============================================================================

package ncv_fpu_pkg;

  import ncv_pkg::*;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------

  localparam int unsigned FpuSlots = 2 * NumLanes;
  localparam int unsigned FpuChunks = BeatBits / 16;
  localparam int unsigned HalfBits = BeatBits / 2;
  localparam int unsigned HalfLanes = NumLanes / 2;

  // FP elements are at least 32 bits, so a mask result fits in 128 bits
  localparam int unsigned MaskBits = MaxGroup * Vlen / 32;

  // --------------------------------------------------------------------------
  // Beat control and lane results
  // --------------------------------------------------------------------------

  typedef struct packed {
    rob_id_t              rob_id;
    logic                 first;
    logic                 last;
    logic                 fma;
    logic                 misc;
    logic                 cvt;
    logic                 divsqrt;
    logic                 narrow;
    logic                 mask_dest;
    logic                 pair;
    beat_idx_t            egrp;
    logic                 write;
    logic                 write_last;
    preg_t                preg;
    logic                 beat;
    beat_t                old;
    logic [FpuSlots-1:0]  slot_active;
    logic [FpuSlots-1:0]  slot_ones;
    logic [FpuChunks-1:0] take_result;
    logic [FpuChunks-1:0] take_ones;
    logic [7:0]           mask_old;
    lane_mask_t           poison;
  } fpu_meta_t;

  typedef struct packed {
    logic [NumLanes-1:0][LaneBits-1:0] result;
    logic [NumLanes-1:0][1:0]          mask;
    logic [NumLanes-1:0][1:0][4:0]     flags;
  } lane_out_t;

endpackage

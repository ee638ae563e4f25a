// ============================================================================
// ncv_fpu_cvt_pkg.sv
// Conversion controls and rounding helpers
// ============================================================================

package ncv_fpu_cvt_pkg;

  import ncv_pkg::*;

  // --------------------------------------------------------------------------
  // Rounding modes and flags
  // --------------------------------------------------------------------------

  localparam logic [2:0] RmRne = 3'd0;
  localparam logic [2:0] RmRtz = 3'd1;
  localparam logic [2:0] RmRdn = 3'd2;
  localparam logic [2:0] RmRup = 3'd3;
  localparam logic [2:0] RmRmm = 3'd4;

  // fflags bits
  localparam int unsigned FlagNv = 4;
  localparam int unsigned FlagDz = 3;
  localparam int unsigned FlagOf = 2;
  localparam int unsigned FlagUf = 1;
  localparam int unsigned FlagNx = 0;

  // --------------------------------------------------------------------------
  // Slot controls
  // --------------------------------------------------------------------------

  // A float side is FP32 at Ew32 and FP64 at Ew64. odd selects round to odd
  // and is only set with rm = RmRtz.
  typedef struct packed {
    logic       src_float;
    logic       src_signed;
    eew_e       src_eew;
    logic       dst_float;
    logic       dst_signed;
    eew_e       dst_eew;
    logic [2:0] rm;
    logic       odd;
  } cvt_ctrl_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  // Increment of a truncated magnitude
  function automatic logic round_up(logic [2:0] rm, logic sign, logic lsb, logic round_bit,
                                    logic sticky);
    case (rm)
      RmRne:   return round_bit && (sticky || lsb);
      RmRdn:   return sign && (round_bit || sticky);
      RmRup:   return !sign && (round_bit || sticky);
      RmRmm:   return round_bit;
      default: return 1'b0;
    endcase
  endfunction

  // An overflowing result is infinite, otherwise the largest finite value
  function automatic logic overflow_to_inf(logic [2:0] rm, logic sign);
    case (rm)
      RmRne, RmRmm: return 1'b1;
      RmRdn:        return sign;
      RmRup:        return !sign;
      default:      return 1'b0;
    endcase
  endfunction

endpackage

// ============================================================================
// ncv_dispatch_pkg.sv
// Decode classes shared by the dispatch stages
// ============================================================================

package ncv_dispatch_pkg;

  import ncv_pkg::*;

  // --------------------------------------------------------------------------
  // Instruction fields
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam logic [6:0] OpcodeLoadFp  = 7'b0000111;
  localparam logic [6:0] OpcodeStoreFp = 7'b0100111;
  localparam logic [6:0] OpcodeOpV     = 7'b1010111;
  // verilog_format: on

  typedef enum logic [2:0] {
    FunctOpivv = 3'b000,
    FunctOpfvv = 3'b001,
    FunctOpmvv = 3'b010,
    FunctOpivi = 3'b011,
    FunctOpivx = 3'b100,
    FunctOpfvf = 3'b101,
    FunctOpmvx = 3'b110,
    FunctOpcfg = 3'b111
  } vfunct3_e;

  // Unit-stride lumop and sumop
  // verilog_format: off
  localparam logic [4:0] UmopNormal     = 5'b00000;
  localparam logic [4:0] UmopWhole      = 5'b01000;
  localparam logic [4:0] UmopMask       = 5'b01011;
  localparam logic [4:0] UmopFaultFirst = 5'b10000;
  // verilog_format: on

  // log2 of the register size in bytes
  localparam int unsigned VlenBytesLog = $clog2(Vlen / 8);

  // --------------------------------------------------------------------------
  // Operand classes
  // --------------------------------------------------------------------------

  // How an operand's EEW and EMUL follow from SEW and LMUL
  typedef enum logic [2:0] {
    RuleSew   = 3'd0,  // SEW, LMUL
    RuleWide  = 3'd1,  // 2*SEW, 2*LMUL
    RuleVf2   = 3'd2,  // SEW/2, LMUL/2
    RuleVf4   = 3'd3,
    RuleVf8   = 3'd4,
    RuleFixed = 3'd5,  // EEW from the instruction, EMUL = EEW/SEW*LMUL
    RuleWhole = 3'd6,  // EEW and EMUL from the instruction
    RuleMask  = 3'd7   // one register of mask bits
  } eew_rule_e;

  // What a source may share with the destination group
  typedef enum logic [1:0] {
    OverlapSpec = 2'd0,  // the general EEW rule
    OverlapNone = 2'd1,
    OverlapFree = 2'd2
  } overlap_e;

  typedef struct packed {
    logic      valid;
    areg_t     base;
    eew_rule_e rule;
    logic      single;   // element 0 only, one register whatever LMUL
    overlap_e  overlap;
  } opnd_spec_t;

  // Effective vector length
  typedef enum logic [1:0] {
    EvlVl        = 2'd0,
    EvlMask      = 2'd1,  // ceil(vl/8)
    EvlWholeMem  = 2'd2,  // registers * VLEN / EEW
    EvlWholeMove = 2'd3   // registers * VLEN / SEW
  } evl_e;

  // --------------------------------------------------------------------------
  // Table rows
  // --------------------------------------------------------------------------

  typedef enum logic [5:0] {
    ShapeArith,
    ShapeShift,
    ShapeAccum,
    ShapeMaskOut,
    ShapeCarryOut,
    ShapeCarryIn,
    ShapeMerge,
    ShapeWiden,
    ShapeWidenW,
    ShapeWidenAccum,
    ShapeNarrow,
    ShapeReduce,
    ShapeReduceW,
    ShapeGather,
    ShapeGather16,
    ShapeSlideUp,
    ShapeSlide1Up,
    ShapeSlide,
    ShapeMaskLogic,
    ShapeCompress,
    ShapeWholeMove,
    ShapeMvXS,
    ShapeMvSX,
    ShapeCount,
    ShapeExt2,
    ShapeExt4,
    ShapeExt8,
    ShapeSetFirst,
    ShapeIota,
    ShapeId,
    ShapeUnary,
    ShapeUnaryWiden,
    ShapeUnaryNarrow
  } shape_e;

  // verilog_format: off
  // Operand forms an encoding exists in: vector, scalar (x or f), immediate
  localparam logic [2:0] FormV   = 3'b100;
  localparam logic [2:0] FormX   = 3'b010;
  localparam logic [2:0] FormI   = 3'b001;
  localparam logic [2:0] FormVX  = 3'b110;
  localparam logic [2:0] FormXI  = 3'b011;
  localparam logic [2:0] FormVXI = 3'b111;

  // FP operand widths: bit 0 at SEW, bit 1 at 2*SEW
  localparam logic [1:0] FpNone  = 2'b00;
  localparam logic [1:0] FpSew   = 2'b01;
  localparam logic [1:0] FpWide  = 2'b10;
  localparam logic [1:0] FpBoth  = 2'b11;
  // verilog_format: on

  typedef struct packed {
    logic [2:0] forms;
    fu_e        fu;
    op_t        op;
    shape_e     shape;
    logic [1:0] fp;
  } row_t;

  function automatic row_t make_row(logic [2:0] forms, fu_e fu, op_t op, shape_e shape);
    row_t row;
    row.forms = forms;
    row.fu    = fu;
    row.op    = op;
    row.shape = shape;
    row.fp    = FpNone;
    return row;
  endfunction

  function automatic row_t fp_row(logic [2:0] forms, fu_e fu, op_t op, shape_e shape,
                                  logic [1:0] fp);
    row_t row;
    row    = make_row(forms, fu, op, shape);
    row.fp = fp;
    return row;
  endfunction

  // --------------------------------------------------------------------------
  // Decoded instruction, before the vtype-dependent checks
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic       known;
    fu_e        fu;
    op_t        op;
    opnd_spec_t vs1;
    opnd_spec_t vs2;
    opnd_spec_t vd;
    eew_e       fixed_eew;
    logic [2:0] whole_emul;
    evl_e       evl;
    logic [1:0] evl_log;
    logic       vd_write;
    logic       masked;
    logic       use_scalar;
    xlen_t      scalar;
    logic       scalar_dest;
    mem_info_t  mem;

    // Legality
    logic uses_vtype;
    logic fp_op;
    logic fp_sew;
    logic fp_wide;
    logic vstart_zero;
    logic v0_forbid;

    // Old destination and vl cases
    logic mask_dest;
    logic narrowing;
    logic accumulate;
    logic all_body;
    logic keeps_vd;
    logic runs_empty;
    logic empty_scalar;
    logic empty_ones;
  } dec_info_t;

  function automatic opnd_spec_t opnd(areg_t base, eew_rule_e rule, overlap_e overlap);
    opnd_spec_t spec;
    spec.valid   = 1'b1;
    spec.base    = base;
    spec.rule    = rule;
    spec.single  = 1'b0;
    spec.overlap = overlap;
    return spec;
  endfunction

  function automatic opnd_spec_t opnd_single(areg_t base, eew_rule_e rule);
    opnd_spec_t spec;
    spec        = opnd(base, rule, OverlapFree);
    spec.single = 1'b1;
    return spec;
  endfunction

  // Memory width field to EEW; the scalar FP widths are not vector forms
  function automatic logic mem_width_valid(logic [2:0] width);
    return width inside {3'b000, 3'b101, 3'b110, 3'b111};
  endfunction

  function automatic eew_e mem_width_eew(logic [2:0] width);
    case (width)
      3'b101:  return Ew16;
      3'b110:  return Ew32;
      3'b111:  return Ew64;
      default: return Ew8;
    endcase
  endfunction

endpackage

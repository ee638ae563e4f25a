// ============================================================================
// ncv_dispatch_decode.sv
// V 1.0 instruction word to operand classes
// ============================================================================

module ncv_dispatch_decode
  import ncv_pkg::*;
  import ncv_dispatch_pkg::*;
(
    input  logic      [31:0] insn_i,
    input  xlen_t            rs1_i,
    output dec_info_t        info_o
);

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------

  logic     [6:0] opcode;
  areg_t          vd_field;
  vfunct3_e       funct3;
  areg_t          vs1_field;
  areg_t          vs2_field;
  logic           vm;
  logic     [5:0] funct6;
  logic     [2:0] nf;
  logic           mew;
  logic     [1:0] mop;
  logic     [2:0] width;
  logic     [2:0] form;
  xlen_t          simm;
  xlen_t          uimm;

  assign opcode    = insn_i[6:0];
  assign vd_field  = insn_i[11:7];
  assign funct3    = vfunct3_e'(insn_i[14:12]);
  assign vs1_field = insn_i[19:15];
  assign vs2_field = insn_i[24:20];
  assign vm        = insn_i[25];
  assign funct6    = insn_i[31:26];
  assign nf        = insn_i[31:29];
  assign mew       = insn_i[28];
  assign mop       = insn_i[27:26];
  assign width     = insn_i[14:12];
  assign simm      = xlen_t'(signed'(vs1_field));
  assign uimm      = xlen_t'(vs1_field);

  always_comb begin
    unique case (funct3)
      FunctOpivv, FunctOpmvv, FunctOpfvv: form = FormV;
      FunctOpivx, FunctOpmvx, FunctOpfvf: form = FormX;
      FunctOpivi:                         form = FormI;
      default:                            form = '0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Operand classes of OP-V
  // --------------------------------------------------------------------------

  row_t      row;
  logic      fp_space;
  logic      arith_ok;
  dec_info_t arith;

  ncv_dispatch_table u_table (
      .funct3_i(funct3),
      .funct6_i(funct6),
      .vs1_i   (vs1_field),
      .row_o   (row)
  );

  assign fp_space = funct3 inside {FunctOpfvv, FunctOpfvf};

  always_comb begin
    arith            = '0;
    arith.fu         = row.fu;
    arith.op         = row.op;
    arith.uses_vtype = 1'b1;
    arith.fp_op      = fp_space;
    arith.fp_sew     = row.fp[0];
    arith.fp_wide    = row.fp[1];
    arith.masked     = !vm;
    arith.vd_write   = 1'b1;
    arith.v0_forbid  = 1'b1;
    arith.evl        = EvlVl;
    arith.vd         = opnd(vd_field, RuleSew, OverlapSpec);
    arith.vs2        = opnd(vs2_field, RuleSew, OverlapSpec);
    arith.vs1        = (form == FormV) ? opnd(vs1_field, RuleSew, OverlapSpec) : '0;
    arith.use_scalar = form != FormV;
    arith.scalar     = (form == FormI) ? simm : rs1_i;
    arith_ok         = 1'b1;

    unique case (row.shape)
      ShapeShift: begin
        if (form == FormI) arith.scalar = uimm;
      end

      ShapeAccum: arith.accumulate = 1'b1;

      ShapeMaskOut: begin
        arith.vd        = opnd(vd_field, RuleMask, OverlapSpec);
        arith.mask_dest = 1'b1;
        arith.v0_forbid = 1'b0;
      end

      // v0 is a carry, so every body element is written
      ShapeCarryOut: begin
        arith.vd        = opnd(vd_field, RuleMask, OverlapSpec);
        arith.mask_dest = 1'b1;
        arith.v0_forbid = 1'b0;
        arith.all_body  = 1'b1;
      end

      ShapeCarryIn: begin
        arith.all_body = 1'b1;
        arith_ok       = !vm;
      end

      // vm = 1 is the plain move, which names v0 in vs2
      ShapeMerge: begin
        arith.all_body = 1'b1;
        if (vm) begin
          arith.vs2 = '0;
          arith.op  = (row.fu == FuFpu) ? op_t'(FpuMv) : op_t'(AluMv);
          arith_ok  = vs2_field == '0;
        end
      end

      ShapeWiden: arith.vd.rule = RuleWide;

      ShapeWidenW: begin
        arith.vd.rule  = RuleWide;
        arith.vs2.rule = RuleWide;
      end

      ShapeWidenAccum: begin
        arith.vd.rule    = RuleWide;
        arith.accumulate = 1'b1;
      end

      ShapeNarrow: begin
        arith.vs2.rule  = RuleWide;
        arith.narrowing = 1'b1;
        if (form == FormI) arith.scalar = uimm;
      end

      ShapeReduce: begin
        arith.vd          = opnd_single(vd_field, RuleSew);
        arith.vs1         = opnd_single(vs1_field, RuleSew);
        arith.vs2.overlap = OverlapFree;
        arith.keeps_vd    = 1'b1;
        arith.vstart_zero = 1'b1;
        arith.v0_forbid   = 1'b0;
      end

      ShapeReduceW: begin
        arith.vd          = opnd_single(vd_field, RuleWide);
        arith.vs1         = opnd_single(vs1_field, RuleWide);
        arith.vs2.overlap = OverlapFree;
        arith.keeps_vd    = 1'b1;
        arith.vstart_zero = 1'b1;
        arith.v0_forbid   = 1'b0;
      end

      ShapeGather: begin
        arith.vs2.overlap = OverlapNone;
        arith.vs1.overlap = OverlapNone;
        if (form == FormI) arith.scalar = uimm;
      end

      ShapeGather16: begin
        arith.vs2.overlap = OverlapNone;
        arith.vs1         = opnd(vs1_field, RuleFixed, OverlapNone);
        arith.fixed_eew   = Ew16;
      end

      // Elements below the offset keep their old values
      ShapeSlideUp: begin
        arith.vs2.overlap = OverlapNone;
        arith.keeps_vd    = 1'b1;
        if (form == FormI) arith.scalar = uimm;
      end

      ShapeSlide1Up: arith.vs2.overlap = OverlapNone;

      ShapeSlide: begin
        if (form == FormI) arith.scalar = uimm;
      end

      ShapeMaskLogic: begin
        arith.vd        = opnd(vd_field, RuleMask, OverlapFree);
        arith.vs2       = opnd(vs2_field, RuleMask, OverlapFree);
        arith.vs1       = opnd(vs1_field, RuleMask, OverlapFree);
        arith.mask_dest = 1'b1;
        arith_ok        = vm;
      end

      ShapeCompress: begin
        arith.vs2.overlap = OverlapNone;
        arith.vs1         = opnd(vs1_field, RuleMask, OverlapNone);
        arith.keeps_vd    = 1'b1;
        arith.vstart_zero = 1'b1;
        arith_ok          = vm;
      end

      // simm[2:0] holds the register count minus one
      ShapeWholeMove: begin
        arith.vd         = opnd(vd_field, RuleWhole, OverlapFree);
        arith.vs2        = opnd(vs2_field, RuleWhole, OverlapFree);
        arith.use_scalar = 1'b0;
        arith.uses_vtype = 1'b0;
        arith.evl        = EvlWholeMove;
        arith.evl_log    = 2'($countones(vs1_field[2:0]));
        arith.whole_emul = {1'b0, arith.evl_log};
        arith_ok         = vm && (vs1_field inside {5'd0, 5'd1, 5'd3, 5'd7});
      end

      ShapeMvXS: begin
        arith.vd          = '0;
        arith.vd_write    = 1'b0;
        arith.vs2         = opnd_single(vs2_field, RuleSew);
        arith.vs1         = '0;
        arith.scalar_dest = 1'b1;
        arith.runs_empty  = 1'b1;
        arith_ok          = vm;
      end

      ShapeMvSX: begin
        arith.vd       = opnd_single(vd_field, RuleSew);
        arith.vs2      = '0;
        arith.keeps_vd = 1'b1;
        arith_ok       = vm && (vs2_field == '0);
      end

      ShapeCount: begin
        arith.vd           = '0;
        arith.vd_write     = 1'b0;
        arith.vs2          = opnd(vs2_field, RuleMask, OverlapFree);
        arith.vs1          = '0;
        arith.scalar_dest  = 1'b1;
        arith.vstart_zero  = 1'b1;
        arith.empty_scalar = 1'b1;
        arith.empty_ones   = row.op == op_t'(PermFirst);
      end

      ShapeExt2: begin
        arith.vs2.rule = RuleVf2;
        arith.vs1      = '0;
      end

      ShapeExt4: begin
        arith.vs2.rule = RuleVf4;
        arith.vs1      = '0;
      end

      ShapeExt8: begin
        arith.vs2.rule = RuleVf8;
        arith.vs1      = '0;
      end

      ShapeSetFirst: begin
        arith.vd          = opnd(vd_field, RuleMask, OverlapSpec);
        arith.vs2         = opnd(vs2_field, RuleMask, OverlapNone);
        arith.vs1         = '0;
        arith.mask_dest   = 1'b1;
        arith.vstart_zero = 1'b1;
      end

      ShapeIota: begin
        arith.vs2         = opnd(vs2_field, RuleMask, OverlapNone);
        arith.vs1         = '0;
        arith.vstart_zero = 1'b1;
      end

      ShapeId: begin
        arith.vs2 = '0;
        arith.vs1 = '0;
        arith_ok  = vs2_field == '0;
      end

      ShapeUnary: arith.vs1 = '0;

      ShapeUnaryWiden: begin
        arith.vd.rule = RuleWide;
        arith.vs1     = '0;
      end

      ShapeUnaryNarrow: begin
        arith.vs2.rule  = RuleWide;
        arith.narrowing = 1'b1;
        arith.vs1       = '0;
      end

      default: ;
    endcase

    arith.known = ((row.forms & form) != '0) && arith_ok;
  end

  // --------------------------------------------------------------------------
  // Loads and stores
  // --------------------------------------------------------------------------

  logic      is_store;
  logic      mem_ok;
  dec_info_t memop;

  assign is_store = opcode == OpcodeStoreFp;

  always_comb begin
    memop            = '0;
    memop.fu         = is_store ? FuStore : FuLoad;
    memop.uses_vtype = 1'b1;
    memop.masked     = !vm;
    memop.vd_write   = !is_store;
    memop.v0_forbid  = 1'b1;
    memop.use_scalar = 1'b1;
    memop.scalar     = rs1_i;
    memop.fixed_eew  = mem_width_eew(width);
    memop.evl        = EvlVl;
    memop.vd         = opnd(vd_field, RuleFixed, OverlapSpec);
    memop.mem.mop    = mop_e'(mop);
    memop.mem.kind   = UnitNormal;
    memop.mem.nf     = nf;
    mem_ok           = !mew && mem_width_valid(width);

    unique case (mop_e'(mop))
      MopUnit: begin
        unique case (vs2_field)
          UmopNormal: ;

          UmopWhole: begin
            memop.mem.kind = UnitWhole;
            memop.vd = opnd(vd_field, RuleWhole, OverlapSpec);
            memop.whole_emul = Lmul1;
            memop.uses_vtype = 1'b0;
            memop.evl = EvlWholeMem;
            memop.evl_log = 2'($countones(nf));
            mem_ok           = mem_ok && vm && (nf inside {3'd0, 3'd1, 3'd3, 3'd7})
                               && (!is_store || width == 3'b000);
          end

          // Byte access of ceil(vl/8) elements, written tail-agnostic
          UmopMask: begin
            memop.mem.kind   = UnitMask;
            memop.vd         = opnd(vd_field, RuleWhole, OverlapSpec);
            memop.whole_emul = Lmul1;
            memop.evl        = EvlMask;
            memop.mask_dest  = !is_store;
            mem_ok           = mem_ok && vm && (nf == '0) && (width == 3'b000);
          end

          UmopFaultFirst: begin
            memop.mem.kind = UnitFaultFirst;
            mem_ok         = mem_ok && !is_store;
          end

          default: mem_ok = 1'b0;
        endcase
      end

      MopStrided: memop.mem.stride_x0 = (vs2_field == '0);

      // Data at SEW, index EEW from the width field
      default: begin
        memop.vd = opnd(vd_field, RuleSew, OverlapSpec);
        memop.vs2 = opnd(vs2_field, RuleFixed, (!is_store && nf != '0) ? OverlapNone : OverlapSpec);
      end
    endcase

    memop.known = mem_ok;
  end

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------

  // vset{i}vl{i} (OPCFG) runs in the host and is illegal here
  always_comb begin
    unique case (opcode)
      OpcodeOpV:                   info_o = (funct3 == FunctOpcfg) ? '0 : arith;
      OpcodeLoadFp, OpcodeStoreFp: info_o = memop;
      default:                     info_o = '0;
    endcase
  end

endmodule

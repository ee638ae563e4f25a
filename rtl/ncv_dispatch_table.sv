// ============================================================================
// ncv_dispatch_table.sv
// OP-V funct6 tables for dispatch decode
// ============================================================================

module ncv_dispatch_table
  import ncv_pkg::*;
  import ncv_dispatch_pkg::*;
(
    input  vfunct3_e       funct3_i,
    input  logic     [5:0] funct6_i,
    input  areg_t          vs1_i,
    output row_t           row_o
);

  // --------------------------------------------------------------------------
  // Integer table (OPIVV, OPIVX, OPIVI)
  // --------------------------------------------------------------------------

  row_t opi_row;

  // verilog_format: off
  always_comb begin
    opi_row = '0;
    unique case (funct6_i)
      6'b000000: opi_row = make_row(FormVXI, FuAlu,  AluAdd,        ShapeArith);
      6'b000010: opi_row = make_row(FormVX,  FuAlu,  AluSub,        ShapeArith);
      6'b000011: opi_row = make_row(FormXI,  FuAlu,  AluRsub,       ShapeArith);
      6'b000100: opi_row = make_row(FormVX,  FuAlu,  AluMinu,       ShapeArith);
      6'b000101: opi_row = make_row(FormVX,  FuAlu,  AluMin,        ShapeArith);
      6'b000110: opi_row = make_row(FormVX,  FuAlu,  AluMaxu,       ShapeArith);
      6'b000111: opi_row = make_row(FormVX,  FuAlu,  AluMax,        ShapeArith);
      6'b001001: opi_row = make_row(FormVXI, FuAlu,  AluAnd,        ShapeArith);
      6'b001010: opi_row = make_row(FormVXI, FuAlu,  AluOr,         ShapeArith);
      6'b001011: opi_row = make_row(FormVXI, FuAlu,  AluXor,        ShapeArith);
      6'b001100: opi_row = make_row(FormVXI, FuPerm, PermRgather,   ShapeGather);
      6'b001110: begin
        if (funct3_i == FunctOpivv) begin
          opi_row = make_row(FormV, FuPerm, PermRgatherei16, ShapeGather16);
        end else begin
          opi_row = make_row(FormXI, FuPerm, PermSlideup, ShapeSlideUp);
        end
      end
      6'b001111: opi_row = make_row(FormXI,  FuPerm, PermSlidedown, ShapeSlide);
      6'b010000: opi_row = make_row(FormVXI, FuAlu,  AluAdc,        ShapeCarryIn);
      6'b010001: opi_row = make_row(FormVXI, FuAlu,  AluMadc,       ShapeCarryOut);
      6'b010010: opi_row = make_row(FormVX,  FuAlu,  AluSbc,        ShapeCarryIn);
      6'b010011: opi_row = make_row(FormVX,  FuAlu,  AluMsbc,       ShapeCarryOut);
      6'b010111: opi_row = make_row(FormVXI, FuAlu,  AluMerge,      ShapeMerge);
      6'b011000: opi_row = make_row(FormVXI, FuAlu,  AluMseq,       ShapeMaskOut);
      6'b011001: opi_row = make_row(FormVXI, FuAlu,  AluMsne,       ShapeMaskOut);
      6'b011010: opi_row = make_row(FormVX,  FuAlu,  AluMsltu,      ShapeMaskOut);
      6'b011011: opi_row = make_row(FormVX,  FuAlu,  AluMslt,       ShapeMaskOut);
      6'b011100: opi_row = make_row(FormVXI, FuAlu,  AluMsleu,      ShapeMaskOut);
      6'b011101: opi_row = make_row(FormVXI, FuAlu,  AluMsle,       ShapeMaskOut);
      6'b011110: opi_row = make_row(FormXI,  FuAlu,  AluMsgtu,      ShapeMaskOut);
      6'b011111: opi_row = make_row(FormXI,  FuAlu,  AluMsgt,       ShapeMaskOut);
      6'b100000: opi_row = make_row(FormVXI, FuAlu,  AluSaddu,      ShapeArith);
      6'b100001: opi_row = make_row(FormVXI, FuAlu,  AluSadd,       ShapeArith);
      6'b100010: opi_row = make_row(FormVX,  FuAlu,  AluSsubu,      ShapeArith);
      6'b100011: opi_row = make_row(FormVX,  FuAlu,  AluSsub,       ShapeArith);
      6'b100101: opi_row = make_row(FormVXI, FuAlu,  AluSll,        ShapeShift);
      6'b100111: begin
        if (funct3_i == FunctOpivi) begin
          opi_row = make_row(FormI, FuAlu, AluMvWhole, ShapeWholeMove);
        end else begin
          opi_row = make_row(FormVX, FuMul, MulSmul, ShapeArith);
        end
      end
      6'b101000: opi_row = make_row(FormVXI, FuAlu,  AluSrl,        ShapeShift);
      6'b101001: opi_row = make_row(FormVXI, FuAlu,  AluSra,        ShapeShift);
      6'b101010: opi_row = make_row(FormVXI, FuAlu,  AluSsrl,       ShapeShift);
      6'b101011: opi_row = make_row(FormVXI, FuAlu,  AluSsra,       ShapeShift);
      6'b101100: opi_row = make_row(FormVXI, FuAlu,  AluNsrl,       ShapeNarrow);
      6'b101101: opi_row = make_row(FormVXI, FuAlu,  AluNsra,       ShapeNarrow);
      6'b101110: opi_row = make_row(FormVXI, FuAlu,  AluNclipu,     ShapeNarrow);
      6'b101111: opi_row = make_row(FormVXI, FuAlu,  AluNclip,      ShapeNarrow);
      6'b110000: opi_row = make_row(FormV,   FuPerm, PermWredsumu,  ShapeReduceW);
      6'b110001: opi_row = make_row(FormV,   FuPerm, PermWredsum,   ShapeReduceW);
      default:   opi_row = '0;
    endcase
  end
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Multiply and mask table (OPMVV, OPMVX)
  // --------------------------------------------------------------------------

  row_t opm_row;

  // verilog_format: off
  always_comb begin
    opm_row = '0;
    unique case (funct6_i)
      6'b000000: opm_row = make_row(FormV,  FuPerm, PermRedsum,     ShapeReduce);
      6'b000001: opm_row = make_row(FormV,  FuPerm, PermRedand,     ShapeReduce);
      6'b000010: opm_row = make_row(FormV,  FuPerm, PermRedor,      ShapeReduce);
      6'b000011: opm_row = make_row(FormV,  FuPerm, PermRedxor,     ShapeReduce);
      6'b000100: opm_row = make_row(FormV,  FuPerm, PermRedminu,    ShapeReduce);
      6'b000101: opm_row = make_row(FormV,  FuPerm, PermRedmin,     ShapeReduce);
      6'b000110: opm_row = make_row(FormV,  FuPerm, PermRedmaxu,    ShapeReduce);
      6'b000111: opm_row = make_row(FormV,  FuPerm, PermRedmax,     ShapeReduce);
      6'b001000: opm_row = make_row(FormVX, FuAlu,  AluAaddu,       ShapeArith);
      6'b001001: opm_row = make_row(FormVX, FuAlu,  AluAadd,        ShapeArith);
      6'b001010: opm_row = make_row(FormVX, FuAlu,  AluAsubu,       ShapeArith);
      6'b001011: opm_row = make_row(FormVX, FuAlu,  AluAsub,        ShapeArith);
      6'b001110: opm_row = make_row(FormX,  FuPerm, PermSlide1up,   ShapeSlide1Up);
      6'b001111: opm_row = make_row(FormX,  FuPerm, PermSlide1down, ShapeSlide);

      // VWXUNARY0 and VRXUNARY0
      6'b010000: begin
        if (funct3_i == FunctOpmvx) begin
          opm_row = make_row(FormX, FuPerm, PermMvSX, ShapeMvSX);
        end else begin
          unique case (vs1_i)
            5'b00000: opm_row = make_row(FormV, FuPerm, PermMvXS,  ShapeMvXS);
            5'b10000: opm_row = make_row(FormV, FuPerm, PermCpop,  ShapeCount);
            5'b10001: opm_row = make_row(FormV, FuPerm, PermFirst, ShapeCount);
            default:  opm_row = '0;
          endcase
        end
      end

      // VXUNARY0
      6'b010010: begin
        unique case (vs1_i)
          5'b00010: opm_row = make_row(FormV, FuAlu,  AluZext,  ShapeExt8);
          5'b00011: opm_row = make_row(FormV, FuAlu,  AluSext,  ShapeExt8);
          5'b00100: opm_row = make_row(FormV, FuAlu,  AluZext,  ShapeExt4);
          5'b00101: opm_row = make_row(FormV, FuAlu,  AluSext,  ShapeExt4);
          5'b00110: opm_row = make_row(FormV, FuAlu,  AluZext,  ShapeExt2);
          5'b00111: opm_row = make_row(FormV, FuAlu,  AluSext,  ShapeExt2);
          default:  opm_row = '0;
        endcase
      end

      // VMUNARY0
      6'b010100: begin
        unique case (vs1_i)
          5'b00001: opm_row = make_row(FormV, FuPerm, PermMsbf, ShapeSetFirst);
          5'b00010: opm_row = make_row(FormV, FuPerm, PermMsof, ShapeSetFirst);
          5'b00011: opm_row = make_row(FormV, FuPerm, PermMsif, ShapeSetFirst);
          5'b10000: opm_row = make_row(FormV, FuPerm, PermIota, ShapeIota);
          5'b10001: opm_row = make_row(FormV, FuPerm, PermId,   ShapeId);
          default:  opm_row = '0;
        endcase
      end

      6'b010111: opm_row = make_row(FormV,  FuPerm, PermCompress,   ShapeCompress);
      6'b011000: opm_row = make_row(FormV,  FuPerm, PermMandn,      ShapeMaskLogic);
      6'b011001: opm_row = make_row(FormV,  FuPerm, PermMand,       ShapeMaskLogic);
      6'b011010: opm_row = make_row(FormV,  FuPerm, PermMor,        ShapeMaskLogic);
      6'b011011: opm_row = make_row(FormV,  FuPerm, PermMxor,       ShapeMaskLogic);
      6'b011100: opm_row = make_row(FormV,  FuPerm, PermMorn,       ShapeMaskLogic);
      6'b011101: opm_row = make_row(FormV,  FuPerm, PermMnand,      ShapeMaskLogic);
      6'b011110: opm_row = make_row(FormV,  FuPerm, PermMnor,       ShapeMaskLogic);
      6'b011111: opm_row = make_row(FormV,  FuPerm, PermMxnor,      ShapeMaskLogic);
      6'b100000: opm_row = make_row(FormVX, FuMul,  MulDivu,        ShapeArith);
      6'b100001: opm_row = make_row(FormVX, FuMul,  MulDiv,         ShapeArith);
      6'b100010: opm_row = make_row(FormVX, FuMul,  MulRemu,        ShapeArith);
      6'b100011: opm_row = make_row(FormVX, FuMul,  MulRem,         ShapeArith);
      6'b100100: opm_row = make_row(FormVX, FuMul,  MulMulhu,       ShapeArith);
      6'b100101: opm_row = make_row(FormVX, FuMul,  MulMul,         ShapeArith);
      6'b100110: opm_row = make_row(FormVX, FuMul,  MulMulhsu,      ShapeArith);
      6'b100111: opm_row = make_row(FormVX, FuMul,  MulMulh,        ShapeArith);
      6'b101001: opm_row = make_row(FormVX, FuMul,  MulMadd,        ShapeAccum);
      6'b101011: opm_row = make_row(FormVX, FuMul,  MulNmsub,       ShapeAccum);
      6'b101101: opm_row = make_row(FormVX, FuMul,  MulMacc,        ShapeAccum);
      6'b101111: opm_row = make_row(FormVX, FuMul,  MulNmsac,       ShapeAccum);
      6'b110000: opm_row = make_row(FormVX, FuAlu,  AluWaddu,       ShapeWiden);
      6'b110001: opm_row = make_row(FormVX, FuAlu,  AluWadd,        ShapeWiden);
      6'b110010: opm_row = make_row(FormVX, FuAlu,  AluWsubu,       ShapeWiden);
      6'b110011: opm_row = make_row(FormVX, FuAlu,  AluWsub,        ShapeWiden);
      6'b110100: opm_row = make_row(FormVX, FuAlu,  AluWaddu,       ShapeWidenW);
      6'b110101: opm_row = make_row(FormVX, FuAlu,  AluWadd,        ShapeWidenW);
      6'b110110: opm_row = make_row(FormVX, FuAlu,  AluWsubu,       ShapeWidenW);
      6'b110111: opm_row = make_row(FormVX, FuAlu,  AluWsub,        ShapeWidenW);
      6'b111000: opm_row = make_row(FormVX, FuMul,  MulWmulu,       ShapeWiden);
      6'b111010: opm_row = make_row(FormVX, FuMul,  MulWmulsu,      ShapeWiden);
      6'b111011: opm_row = make_row(FormVX, FuMul,  MulWmul,        ShapeWiden);
      6'b111100: opm_row = make_row(FormVX, FuMul,  MulWmaccu,      ShapeWidenAccum);
      6'b111101: opm_row = make_row(FormVX, FuMul,  MulWmacc,       ShapeWidenAccum);
      6'b111110: opm_row = make_row(FormX,  FuMul,  MulWmaccus,     ShapeWidenAccum);
      6'b111111: opm_row = make_row(FormVX, FuMul,  MulWmaccsu,     ShapeWidenAccum);
      default:   opm_row = '0;
    endcase
  end
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Floating-point table (OPFVV, OPFVF)
  // --------------------------------------------------------------------------

  row_t opf_row;

  // verilog_format: off
  always_comb begin
    opf_row = '0;
    unique case (funct6_i)
      6'b000000: opf_row = fp_row(FormVX, FuFpu,  FpuAdd,          ShapeArith,      FpSew);
      6'b000001: opf_row = fp_row(FormV,  FuPerm, PermFredusum,    ShapeReduce,     FpSew);
      6'b000010: opf_row = fp_row(FormVX, FuFpu,  FpuSub,          ShapeArith,      FpSew);
      6'b000011: opf_row = fp_row(FormV,  FuPerm, PermFredosum,    ShapeReduce,     FpSew);
      6'b000100: opf_row = fp_row(FormVX, FuFpu,  FpuMin,          ShapeArith,      FpSew);
      6'b000101: opf_row = fp_row(FormV,  FuPerm, PermFredmin,     ShapeReduce,     FpSew);
      6'b000110: opf_row = fp_row(FormVX, FuFpu,  FpuMax,          ShapeArith,      FpSew);
      6'b000111: opf_row = fp_row(FormV,  FuPerm, PermFredmax,     ShapeReduce,     FpSew);
      6'b001000: opf_row = fp_row(FormVX, FuFpu,  FpuSgnj,         ShapeArith,      FpSew);
      6'b001001: opf_row = fp_row(FormVX, FuFpu,  FpuSgnjn,        ShapeArith,      FpSew);
      6'b001010: opf_row = fp_row(FormVX, FuFpu,  FpuSgnjx,        ShapeArith,      FpSew);
      6'b001110: opf_row = fp_row(FormX,  FuPerm, PermFslide1up,   ShapeSlide1Up,   FpSew);
      6'b001111: opf_row = fp_row(FormX,  FuPerm, PermFslide1down, ShapeSlide,      FpSew);

      // VWFUNARY0 and VRFUNARY0
      6'b010000: begin
        if (funct3_i == FunctOpfvf) begin
          opf_row = fp_row(FormX, FuPerm, PermFmvSF, ShapeMvSX, FpSew);
        end else if (vs1_i == 5'b00000) begin
          opf_row = fp_row(FormV, FuPerm, PermFmvFS, ShapeMvXS, FpSew);
        end else begin
          opf_row = '0;
        end
      end

      // VFUNARY0, converts
      6'b010010: begin
        unique case (vs1_i)
          5'b00000: opf_row = fp_row(FormV, FuFpu, FpuCvtXuF,     ShapeUnary,       FpSew);
          5'b00001: opf_row = fp_row(FormV, FuFpu, FpuCvtXF,      ShapeUnary,       FpSew);
          5'b00010: opf_row = fp_row(FormV, FuFpu, FpuCvtFXu,     ShapeUnary,       FpSew);
          5'b00011: opf_row = fp_row(FormV, FuFpu, FpuCvtFX,      ShapeUnary,       FpSew);
          5'b00110: opf_row = fp_row(FormV, FuFpu, FpuCvtRtzXuF,  ShapeUnary,       FpSew);
          5'b00111: opf_row = fp_row(FormV, FuFpu, FpuCvtRtzXF,   ShapeUnary,       FpSew);
          5'b01000: opf_row = fp_row(FormV, FuFpu, FpuWcvtXuF,    ShapeUnaryWiden,  FpSew);
          5'b01001: opf_row = fp_row(FormV, FuFpu, FpuWcvtXF,     ShapeUnaryWiden,  FpSew);
          5'b01010: opf_row = fp_row(FormV, FuFpu, FpuWcvtFXu,    ShapeUnaryWiden,  FpWide);
          5'b01011: opf_row = fp_row(FormV, FuFpu, FpuWcvtFX,     ShapeUnaryWiden,  FpWide);
          5'b01100: opf_row = fp_row(FormV, FuFpu, FpuWcvtFF,     ShapeUnaryWiden,  FpBoth);
          5'b01110: opf_row = fp_row(FormV, FuFpu, FpuWcvtRtzXuF, ShapeUnaryWiden,  FpSew);
          5'b01111: opf_row = fp_row(FormV, FuFpu, FpuWcvtRtzXF,  ShapeUnaryWiden,  FpSew);
          5'b10000: opf_row = fp_row(FormV, FuFpu, FpuNcvtXuF,    ShapeUnaryNarrow, FpWide);
          5'b10001: opf_row = fp_row(FormV, FuFpu, FpuNcvtXF,     ShapeUnaryNarrow, FpWide);
          5'b10010: opf_row = fp_row(FormV, FuFpu, FpuNcvtFXu,    ShapeUnaryNarrow, FpSew);
          5'b10011: opf_row = fp_row(FormV, FuFpu, FpuNcvtFX,     ShapeUnaryNarrow, FpSew);
          5'b10100: opf_row = fp_row(FormV, FuFpu, FpuNcvtFF,     ShapeUnaryNarrow, FpBoth);
          5'b10101: opf_row = fp_row(FormV, FuFpu, FpuNcvtRodFF,  ShapeUnaryNarrow, FpBoth);
          5'b10110: opf_row = fp_row(FormV, FuFpu, FpuNcvtRtzXuF, ShapeUnaryNarrow, FpWide);
          5'b10111: opf_row = fp_row(FormV, FuFpu, FpuNcvtRtzXF,  ShapeUnaryNarrow, FpWide);
          default:  opf_row = '0;
        endcase
      end

      // VFUNARY1
      6'b010011: begin
        unique case (vs1_i)
          5'b00000: opf_row = fp_row(FormV, FuFpu, FpuSqrt,       ShapeUnary,       FpSew);
          5'b00100: opf_row = fp_row(FormV, FuFpu, FpuRsqrt7,     ShapeUnary,       FpSew);
          5'b00101: opf_row = fp_row(FormV, FuFpu, FpuRec7,       ShapeUnary,       FpSew);
          5'b10000: opf_row = fp_row(FormV, FuFpu, FpuClass,      ShapeUnary,       FpSew);
          default:  opf_row = '0;
        endcase
      end

      6'b010111: opf_row = fp_row(FormX,  FuFpu,  FpuMerge,        ShapeMerge,      FpSew);
      6'b011000: opf_row = fp_row(FormVX, FuFpu,  FpuMfeq,         ShapeMaskOut,    FpSew);
      6'b011001: opf_row = fp_row(FormVX, FuFpu,  FpuMfle,         ShapeMaskOut,    FpSew);
      6'b011011: opf_row = fp_row(FormVX, FuFpu,  FpuMflt,         ShapeMaskOut,    FpSew);
      6'b011100: opf_row = fp_row(FormVX, FuFpu,  FpuMfne,         ShapeMaskOut,    FpSew);
      6'b011101: opf_row = fp_row(FormX,  FuFpu,  FpuMfgt,         ShapeMaskOut,    FpSew);
      6'b011111: opf_row = fp_row(FormX,  FuFpu,  FpuMfge,         ShapeMaskOut,    FpSew);
      6'b100000: opf_row = fp_row(FormVX, FuFpu,  FpuDiv,          ShapeArith,      FpSew);
      6'b100001: opf_row = fp_row(FormX,  FuFpu,  FpuRdiv,         ShapeArith,      FpSew);
      6'b100100: opf_row = fp_row(FormVX, FuFpu,  FpuMul,          ShapeArith,      FpSew);
      6'b100111: opf_row = fp_row(FormX,  FuFpu,  FpuRsub,         ShapeArith,      FpSew);
      6'b101000: opf_row = fp_row(FormVX, FuFpu,  FpuMadd,         ShapeAccum,      FpSew);
      6'b101001: opf_row = fp_row(FormVX, FuFpu,  FpuNmadd,        ShapeAccum,      FpSew);
      6'b101010: opf_row = fp_row(FormVX, FuFpu,  FpuMsub,         ShapeAccum,      FpSew);
      6'b101011: opf_row = fp_row(FormVX, FuFpu,  FpuNmsub,        ShapeAccum,      FpSew);
      6'b101100: opf_row = fp_row(FormVX, FuFpu,  FpuMacc,         ShapeAccum,      FpSew);
      6'b101101: opf_row = fp_row(FormVX, FuFpu,  FpuNmacc,        ShapeAccum,      FpSew);
      6'b101110: opf_row = fp_row(FormVX, FuFpu,  FpuMsac,         ShapeAccum,      FpSew);
      6'b101111: opf_row = fp_row(FormVX, FuFpu,  FpuNmsac,        ShapeAccum,      FpSew);
      6'b110000: opf_row = fp_row(FormVX, FuFpu,  FpuWadd,         ShapeWiden,      FpBoth);
      6'b110001: opf_row = fp_row(FormV,  FuPerm, PermFwredusum,   ShapeReduceW,    FpBoth);
      6'b110010: opf_row = fp_row(FormVX, FuFpu,  FpuWsub,         ShapeWiden,      FpBoth);
      6'b110011: opf_row = fp_row(FormV,  FuPerm, PermFwredosum,   ShapeReduceW,    FpBoth);
      6'b110100: opf_row = fp_row(FormVX, FuFpu,  FpuWadd,         ShapeWidenW,     FpBoth);
      6'b110110: opf_row = fp_row(FormVX, FuFpu,  FpuWsub,         ShapeWidenW,     FpBoth);
      6'b111000: opf_row = fp_row(FormVX, FuFpu,  FpuWmul,         ShapeWiden,      FpBoth);
      6'b111100: opf_row = fp_row(FormVX, FuFpu,  FpuWmacc,        ShapeWidenAccum, FpBoth);
      6'b111101: opf_row = fp_row(FormVX, FuFpu,  FpuWnmacc,       ShapeWidenAccum, FpBoth);
      6'b111110: opf_row = fp_row(FormVX, FuFpu,  FpuWmsac,        ShapeWidenAccum, FpBoth);
      6'b111111: opf_row = fp_row(FormVX, FuFpu,  FpuWnmsac,       ShapeWidenAccum, FpBoth);
      default:   opf_row = '0;
    endcase
  end
  // verilog_format: on

  always_comb begin
    unique case (funct3_i)
      FunctOpivv, FunctOpivx, FunctOpivi: row_o = opi_row;
      FunctOpmvv, FunctOpmvx:             row_o = opm_row;
      FunctOpfvv, FunctOpfvf:             row_o = opf_row;
      default:                            row_o = '0;
    endcase
  end

endmodule

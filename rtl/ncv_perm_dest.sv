// ============================================================================
// ncv_perm_dest.sv
// Destination element policies and byte select for one pass
// ============================================================================

module ncv_perm_dest
  import ncv_pkg::*;
  import ncv_perm_pkg::*;
#(
    parameter int unsigned Lanes      = NumLanes,
    // Derived
    parameter int unsigned Passes     = NumLanes / Lanes,
    parameter int unsigned PassW      = Passes > 1 ? $clog2(Passes) : 1,
    parameter int unsigned ChunkBits  = Lanes * LaneBits,
    parameter int unsigned ChunkBytes = ChunkBits / 8
) (
    input dest_mode_e                   mode_i,
    input perm_op_e                     op_i,
    // Instruction fields, some unused
    /* verilator lint_off UNUSEDSIGNAL */
    input perm_instr_t                  instr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input beat_idx_t                    beat_i,
    input logic        [     PassW-1:0] pass_i,
    input logic        [      Vlen-1:0] mask_i,
    input logic        [2*NumLanes-1:0] mask_poison_i,
    input eew_e                         acc_eew_i,

    // Byte sources, the bytes of this pass
    input logic [ ChunkBits-1:0] funnel_data_i,
    input logic [ChunkBytes-1:0] funnel_poison_i,
    input logic [ ChunkBits-1:0] old_data_i,
    input logic [     Lanes-1:0] old_poison_i,
    input logic [ ChunkBits-1:0] acc_i,
    input logic                  acc_poison_i,
    input logic [ ChunkBits-1:0] bits_data_i,
    input logic [     Lanes-1:0] bits_poison_i,
    input logic [ ChunkBits-1:0] iota_data_i,
    input logic                  iota_poison_i,

    output logic [ChunkBits-1:0] data_o,
    output logic [    Lanes-1:0] poison_o,

    // Element classes the sequencer needs for poison
    output logic [ChunkBytes-1:0] prestart_o,
    output logic [ChunkBytes-1:0] tail_o,
    output logic [ChunkBytes-1:0] kept_low_o,
    output logic [ChunkBytes-1:0] mask_poison_o
);

  localparam int unsigned ByteAddrW = BeatIdxW + $clog2(BeatBytes);
  localparam int unsigned LaneBytes = LaneBits / 8;
  localparam int unsigned LaneIdxW = Lanes > 1 ? $clog2(Lanes) : 1;

  typedef enum logic [2:0] {
    SelFunnel,
    SelOld,
    SelOnes,
    SelZero,
    SelScalar,
    SelAccumulator,
    SelUnit
  } byte_sel_e;

  logic is_slide_up;
  logic is_slide_down;
  logic is_slide1;
  logic is_fp_scalar;

  always_comb begin
    is_slide_up   = op_i inside {PermSlideup, PermSlide1up, PermFslide1up};
    is_slide_down = op_i inside {PermSlidedown, PermSlide1down, PermFslide1down};
    is_slide1     = op_i inside {PermSlide1up, PermSlide1down, PermFslide1up, PermFslide1down};
    is_fp_scalar  = op_i inside {PermFslide1up, PermFslide1down, PermFmvSF};
  end

  // --------------------------------------------------------------------------
  // Element classification of the current destination beat
  // --------------------------------------------------------------------------

  xlen_t                       scalar_value;
  logic  [ChunkBytes-1:0]      byte_active;
  logic  [ChunkBytes-1:0]      byte_prestart;
  logic  [ChunkBytes-1:0]      byte_tail;
  logic  [ChunkBytes-1:0]      byte_first_elem;
  logic  [ChunkBytes-1:0]      byte_last_body;
  logic  [ChunkBytes-1:0]      byte_below_offset;
  logic  [ChunkBytes-1:0]      byte_past_source;
  logic  [ChunkBytes-1:0]      byte_kept_low;
  logic  [ChunkBytes-1:0]      byte_mask_poison;
  logic  [ChunkBytes-1:0][3:0] byte_in_elem;
  logic  [           3:0]      sew_bytes;

  assign sew_bytes = eew_bytes(instr_i.sew);

  // Body elements below the offset of vslideup keep their old value, ahead
  // of the mask policy
  assign byte_kept_low = (op_i == PermSlideup) ? byte_below_offset : '0;

  // FP32 scalars that are not NaN-boxed read as the canonical NaN
  always_comb begin
    scalar_value = instr_i.scalar;
    if (is_fp_scalar && (instr_i.sew == Ew32) && (instr_i.scalar[63:32] != 32'hffff_ffff)) begin
      scalar_value = xlen_t'(32'h7fc0_0000);
    end
  end

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < ChunkBytes; byte_idx++) begin
      automatic
      logic [ByteAddrW-1:0]
      byte_addr = {beat_i, 5'd0} | ByteAddrW'((32'(pass_i) * ChunkBytes) | byte_idx);
      automatic vl_t elem = vl_t'(byte_addr) >> instr_i.sew;
      byte_in_elem[byte_idx]      = 4'(byte_idx) & (sew_bytes - 4'd1);
      byte_prestart[byte_idx]     = elem < vl_t'(instr_i.vstart);
      byte_tail[byte_idx]         = elem >= instr_i.vl;
      byte_active[byte_idx]       = !instr_i.masked || mask_i[elem[ElemW-1:0]];
      byte_first_elem[byte_idx]   = (elem == '0);
      byte_last_body[byte_idx]    = (elem == instr_i.vl - vl_t'(1));
      byte_below_offset[byte_idx] = elem < instr_i.offset;
      byte_past_source[byte_idx]  = (elem + instr_i.offset) >= instr_i.vlmax;
      byte_mask_poison[byte_idx]  = instr_i.masked && mask_poison_i[elem[ElemW-1:6]];
    end
  end

  // --------------------------------------------------------------------------
  // Destination beat
  // --------------------------------------------------------------------------

  byte_sel_e [ChunkBytes-1:0] byte_sel;
  logic      [ ChunkBits-1:0] data;
  logic      [ChunkBytes-1:0] out_byte_poison;

  always_comb begin
    automatic logic [3:0] acc_bytes = eew_bytes(acc_eew_i);
    for (int unsigned byte_idx = 0; byte_idx < ChunkBytes; byte_idx++) begin
      automatic byte_sel_e tail_sel = instr_i.vta ? SelOnes : SelOld;
      byte_sel[byte_idx] = SelOld;

      unique case (mode_i)
        DestSlide: begin
          if (byte_prestart[byte_idx]) begin
            byte_sel[byte_idx] = SelOld;
          end else if (byte_tail[byte_idx]) begin
            byte_sel[byte_idx] = tail_sel;
          end else if (byte_kept_low[byte_idx]) begin
            byte_sel[byte_idx] = SelOld;
          end else if (!byte_active[byte_idx]) begin
            byte_sel[byte_idx] = instr_i.vma ? SelOnes : SelOld;
          end else if (is_slide1 && is_slide_up && byte_first_elem[byte_idx]) begin
            byte_sel[byte_idx] = SelScalar;
          end else if (is_slide1 && is_slide_down && byte_last_body[byte_idx]) begin
            byte_sel[byte_idx] = SelScalar;
          end else if (is_slide_down && byte_past_source[byte_idx]) begin
            byte_sel[byte_idx] = SelZero;
          end else begin
            byte_sel[byte_idx] = SelFunnel;
          end
        end
        DestToVector: begin
          if (byte_prestart[byte_idx]) begin
            byte_sel[byte_idx] = SelOld;
          end else if (byte_first_elem[byte_idx]) begin
            byte_sel[byte_idx] = SelScalar;
          end else begin
            byte_sel[byte_idx] = tail_sel;
          end
        end
        DestMaskBits: byte_sel[byte_idx] = SelUnit;
        DestIota: begin
          if (byte_prestart[byte_idx]) begin
            byte_sel[byte_idx] = SelOld;
          end else if (byte_tail[byte_idx]) begin
            byte_sel[byte_idx] = tail_sel;
          end else if (!byte_active[byte_idx]) begin
            byte_sel[byte_idx] = instr_i.vma ? SelOnes : SelOld;
          end else begin
            byte_sel[byte_idx] = SelUnit;
          end
        end
        DestReduce: begin
          if ((beat_i == '0) && (pass_i == '0) && (5'(byte_idx) < 5'(acc_bytes))) begin
            byte_sel[byte_idx] = SelAccumulator;
          end else begin
            byte_sel[byte_idx] = tail_sel;
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < ChunkBytes; byte_idx++) begin
      automatic logic [LaneIdxW-1:0] lane = LaneIdxW'(byte_idx / LaneBytes);
      unique case (byte_sel[byte_idx])
        SelFunnel: begin
          data[8*byte_idx+:8] = funnel_data_i[8*byte_idx+:8];
          out_byte_poison[byte_idx] = funnel_poison_i[byte_idx];
        end
        SelOnes: begin
          data[8*byte_idx+:8] = 8'hff;
          out_byte_poison[byte_idx] = 1'b0;
        end
        SelZero: begin
          data[8*byte_idx+:8] = 8'h00;
          out_byte_poison[byte_idx] = 1'b0;
        end
        SelScalar: begin
          data[8*byte_idx+:8] = scalar_value[8*byte_in_elem[byte_idx]+:8];
          out_byte_poison[byte_idx] = 1'b0;
        end
        SelAccumulator: begin
          data[8*byte_idx+:8] = acc_i[8*byte_idx+:8];
          out_byte_poison[byte_idx] = acc_poison_i;
        end
        SelUnit: begin
          if (mode_i == DestMaskBits) begin
            data[8*byte_idx+:8] = bits_data_i[8*byte_idx+:8];
            out_byte_poison[byte_idx] = bits_poison_i[lane];
          end else begin
            data[8*byte_idx+:8] = iota_data_i[8*byte_idx+:8];
            out_byte_poison[byte_idx] = iota_poison_i;
          end
        end
        default: begin
          data[8*byte_idx+:8] = old_data_i[8*byte_idx+:8];
          out_byte_poison[byte_idx] = old_poison_i[lane];
        end
      endcase
    end

    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      poison_o[lane] = |out_byte_poison[lane*LaneBytes+:LaneBytes];
    end
  end

  assign data_o        = data;
  assign prestart_o    = byte_prestart;
  assign tail_o        = byte_tail;
  assign kept_low_o    = byte_kept_low;
  assign mask_poison_o = byte_mask_poison;

endmodule

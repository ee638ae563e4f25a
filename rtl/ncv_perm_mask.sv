// ============================================================================
// ncv_perm_mask.sv
// Mask logic, count, find-first and set-first per pass
// ============================================================================

module ncv_perm_mask
  import ncv_pkg::*;
  import ncv_perm_pkg::*;
#(
    parameter int unsigned Lanes     = NumLanes,
    // Derived
    parameter int unsigned Passes    = NumLanes / Lanes,
    parameter int unsigned PassW     = Passes > 1 ? $clog2(Passes) : 1,
    parameter int unsigned ChunkBits = Lanes * LaneBits,
    parameter int unsigned IndexW    = $clog2(ChunkBits)
) (
    input  perm_op_e                     op_i,
    input  logic                         half_i,
    input  logic        [     PassW-1:0] pass_i,
    // Instruction fields, some unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  perm_instr_t                  instr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  beat_t                        src_i,
    input  lane_mask_t                   src_poison_i,
    input  logic        [      Vlen-1:0] mask_i,
    input  logic        [2*NumLanes-1:0] mask_poison_i,
    input  logic        [ ChunkBits-1:0] old_i,
    input  logic        [     Lanes-1:0] old_poison_i,
    input  logic                         found_i,
    output logic        [ ChunkBits-1:0] data_o,
    output logic        [     Lanes-1:0] poison_o,
    output logic                         consumed_poison_o,
    output logic                         found_o,
    output logic        [      IndexW:0] count_o,
    output logic                         first_valid_o,
    output logic        [    IndexW-1:0] first_index_o
);

  localparam int unsigned BeatBitsLog = $clog2(BeatBits);
  localparam int unsigned Chunks = Vlen / ChunkBits;

  typedef logic [ChunkBits-1:0] chunk_t;
  typedef logic [Lanes-1:0] chunk_lanes_t;

  // Bits of this pass, counted over the whole mask register
  logic [$clog2(Chunks)-1:0] chunk;
  logic [     BeatBitsLog:0] chunk_base;

  assign chunk      = ($clog2(Chunks))'((32'(half_i) * Passes) | 32'(pass_i));
  assign chunk_base = (BeatBitsLog + 1)'(32'(chunk) * ChunkBits);

  // --------------------------------------------------------------------------
  // Element classes
  // --------------------------------------------------------------------------

  chunk_t       source;
  chunk_lanes_t source_poison;
  chunk_t       other;
  chunk_lanes_t other_poison;
  chunk_t       body;
  chunk_t       active;
  chunk_t       effective;
  chunk_t       logic_result;

  always_comb begin
    for (int unsigned bit_idx = 0; bit_idx < ChunkBits; bit_idx++) begin
      automatic vl_t elem = vl_t'(chunk_base) | vl_t'(bit_idx);
      body[bit_idx] = (elem >= vl_t'(instr_i.vstart)) && (elem < instr_i.vl);
    end
  end

  // Source bits of this pass, and the same bits of the mask register (vs1
  // for the mask logical ops)
  assign source        = src_i[32'(pass_i)*ChunkBits+:ChunkBits];
  assign source_poison = src_poison_i[32'(pass_i)*Lanes+:Lanes];
  assign other         = mask_i[32'(chunk)*ChunkBits+:ChunkBits];
  assign other_poison  = mask_poison_i[32'(chunk)*Lanes+:Lanes];

  assign active        = instr_i.masked ? other : '1;
  assign effective     = source & active & body;

  always_comb begin
    unique case (op_i)
      PermMand:  logic_result = source & other;
      PermMnand: logic_result = ~(source & other);
      PermMandn: logic_result = source & ~other;
      PermMxor:  logic_result = source ^ other;
      PermMor:   logic_result = source | other;
      PermMnor:  logic_result = ~(source | other);
      PermMorn:  logic_result = source | ~other;
      default:   logic_result = ~(source ^ other);
    endcase
  end

  // --------------------------------------------------------------------------
  // Prefix OR of set bits
  // --------------------------------------------------------------------------

  // Kogge-Stone levels keep the scan at log2(ChunkBits) OR stages.
  // seen_below[i] is set when an effective bit lies below i in this pass or
  // an earlier one.
  chunk_t prefix;
  chunk_t seen_below;
  chunk_t seen_upto;
  chunk_t first_onehot;

  always_comb begin
    prefix = effective;
    for (int unsigned level = 0; level < IndexW; level++) begin
      prefix = prefix | (prefix << (1 << level));
    end
    seen_upto    = prefix | {ChunkBits{found_i}};
    seen_below   = (prefix << 1) | {ChunkBits{found_i}};
    first_onehot = effective & ~seen_below;
  end

  assign found_o = found_i || (|effective);

  always_comb begin
    first_index_o = '0;
    for (int unsigned bit_idx = 0; bit_idx < ChunkBits; bit_idx++) begin
      first_index_o = first_index_o | ({IndexW{first_onehot[bit_idx]}} & IndexW'(bit_idx));
    end
  end

  assign first_valid_o = |first_onehot;
  assign count_o       = (IndexW + 1)'($countones(effective));

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  chunk_t body_value;
  chunk_t inactive_value;

  always_comb begin
    unique case (op_i)
      PermMsbf: body_value = ~seen_upto;
      PermMsif: body_value = ~seen_below;
      PermMsof: body_value = first_onehot;
      default:  body_value = logic_result;
    endcase
  end

  assign inactive_value = instr_i.vma ? '1 : old_i;

  // Bits below vstart keep the old value, and the tail is always written
  // with ones.
  always_comb begin
    for (int unsigned bit_idx = 0; bit_idx < ChunkBits; bit_idx++) begin
      automatic vl_t elem = vl_t'(chunk_base) | vl_t'(bit_idx);
      if (elem < vl_t'(instr_i.vstart)) begin
        data_o[bit_idx] = old_i[bit_idx];
      end else if (elem >= instr_i.vl) begin
        data_o[bit_idx] = 1'b1;
      end else if (!active[bit_idx]) begin
        data_o[bit_idx] = inactive_value[bit_idx];
      end else begin
        data_o[bit_idx] = body_value[bit_idx];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Poison
  // --------------------------------------------------------------------------

  // A poisoned source lane that holds a body bit is consumed. The scans
  // spread it over the whole beat, the bitwise ops keep it in its lane.
  logic         is_scan;
  chunk_t       from_old;
  chunk_lanes_t body_lanes;
  chunk_lanes_t old_lanes;
  chunk_lanes_t used_poison;

  assign is_scan = op_i inside {PermMsbf, PermMsif, PermMsof, PermCpop, PermFirst};

  always_comb begin
    for (int unsigned bit_idx = 0; bit_idx < ChunkBits; bit_idx++) begin
      automatic vl_t elem = vl_t'(chunk_base) | vl_t'(bit_idx);
      from_old[bit_idx] = (elem < vl_t'(instr_i.vstart)) ||
                          (body[bit_idx] && !active[bit_idx] && !instr_i.vma);
    end
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      body_lanes[lane] = |body[lane*LaneBits+:LaneBits];
      old_lanes[lane]  = |from_old[lane*LaneBits+:LaneBits];
    end
  end

  always_comb begin
    used_poison = body_lanes & source_poison;
    if (instr_i.masked || !is_scan) begin
      used_poison = used_poison | (body_lanes & other_poison);
    end
  end

  assign consumed_poison_o = |used_poison;
  assign poison_o = (is_scan ? {Lanes{|used_poison}} : used_poison) | (old_lanes & old_poison_i);

endmodule

// ============================================================================
// ncv_perm_mask.sv
// Mask logic, count, find-first and set-first per beat
// ============================================================================

module ncv_perm_mask
  import ncv_pkg::*;
  import ncv_perm_pkg::*;
(
    input  perm_op_e                     op_i,
    input  logic                         half_i,
    // Instruction fields, some unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  perm_instr_t                  instr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  beat_t                        src_i,
    input  lane_mask_t                   src_poison_i,
    input  logic        [      Vlen-1:0] mask_i,
    input  logic        [2*NumLanes-1:0] mask_poison_i,
    input  beat_t                        old_i,
    input  lane_mask_t                   old_poison_i,
    input  logic                         found_i,
    output beat_t                        data_o,
    output lane_mask_t                   poison_o,
    output logic                         consumed_poison_o,
    output logic                         found_o,
    output logic        [           8:0] count_o,
    output logic                         first_valid_o,
    output logic        [           7:0] first_index_o
);

  localparam int unsigned BeatBitsLog = $clog2(BeatBits);

  // --------------------------------------------------------------------------
  // Element classes
  // --------------------------------------------------------------------------

  beat_t      other;
  lane_mask_t other_poison;
  beat_t      body;
  beat_t      active;
  beat_t      effective;
  beat_t      logic_result;

  always_comb begin
    for (int unsigned bit_idx = 0; bit_idx < BeatBits; bit_idx++) begin
      automatic vl_t elem = vl_t'({half_i, BeatBitsLog'(bit_idx)});
      body[bit_idx] = (elem >= vl_t'(instr_i.vstart)) && (elem < instr_i.vl);
    end
  end

  // Half of the mask register, or of vs1 for the mask logical ops
  assign other = half_i ? mask_i[Vlen-1:BeatBits] : mask_i[BeatBits-1:0];
  assign other_poison = half_i ? mask_poison_i[2*NumLanes-1:NumLanes] : mask_poison_i[NumLanes-1:0];

  assign active = instr_i.masked ? other : '1;
  assign effective = src_i & active & body;

  always_comb begin
    unique case (op_i)
      PermMand:  logic_result = src_i & other;
      PermMnand: logic_result = ~(src_i & other);
      PermMandn: logic_result = src_i & ~other;
      PermMxor:  logic_result = src_i ^ other;
      PermMor:   logic_result = src_i | other;
      PermMnor:  logic_result = ~(src_i | other);
      PermMorn:  logic_result = src_i | ~other;
      default:   logic_result = ~(src_i ^ other);
    endcase
  end

  // --------------------------------------------------------------------------
  // Prefix OR of set bits
  // --------------------------------------------------------------------------

  // Kogge-Stone levels keep the scan at eight OR stages. seen_below[i] is
  // set when an effective bit lies below i in this beat or an earlier one.
  beat_t prefix;
  beat_t seen_below;
  beat_t seen_upto;
  beat_t first_onehot;

  always_comb begin
    prefix = effective;
    for (int unsigned level = 0; level < BeatBitsLog; level++) begin
      prefix = prefix | (prefix << (1 << level));
    end
    seen_upto    = prefix | {BeatBits{found_i}};
    seen_below   = (prefix << 1) | {BeatBits{found_i}};
    first_onehot = effective & ~seen_below;
  end

  assign found_o = found_i || (|effective);

  always_comb begin
    first_index_o = '0;
    for (int unsigned bit_idx = 0; bit_idx < BeatBits; bit_idx++) begin
      first_index_o = first_index_o | ({8{first_onehot[bit_idx]}} & 8'(bit_idx));
    end
  end

  assign first_valid_o = |first_onehot;
  assign count_o       = 9'($countones(effective));

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  beat_t body_value;
  beat_t inactive_value;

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
    for (int unsigned bit_idx = 0; bit_idx < BeatBits; bit_idx++) begin
      automatic vl_t elem = vl_t'({half_i, BeatBitsLog'(bit_idx)});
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
  logic       is_scan;
  beat_t      from_old;
  lane_mask_t body_lanes;
  lane_mask_t old_lanes;
  lane_mask_t used_poison;

  assign is_scan = op_i inside {PermMsbf, PermMsif, PermMsof, PermCpop, PermFirst};

  always_comb begin
    for (int unsigned bit_idx = 0; bit_idx < BeatBits; bit_idx++) begin
      automatic vl_t elem = vl_t'({half_i, BeatBitsLog'(bit_idx)});
      from_old[bit_idx] = (elem < vl_t'(instr_i.vstart)) ||
                          (body[bit_idx] && !active[bit_idx] && !instr_i.vma);
    end
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      body_lanes[lane] = |body[lane*LaneBits+:LaneBits];
      old_lanes[lane]  = |from_old[lane*LaneBits+:LaneBits];
    end
  end

  always_comb begin
    used_poison = body_lanes & src_poison_i;
    if (instr_i.masked || !is_scan) begin
      used_poison = used_poison | (body_lanes & other_poison);
    end
  end

  assign consumed_poison_o = |used_poison;
  assign poison_o = (is_scan ? {NumLanes{|used_poison}} : used_poison) | (old_lanes & old_poison_i);

endmodule

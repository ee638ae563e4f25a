// ============================================================================
// ncv_perm_iota.sv
// viota and vid values for one pass
// ============================================================================

module ncv_perm_iota
  import ncv_pkg::*;
  import ncv_perm_pkg::*;
#(
    parameter int unsigned Lanes      = NumLanes,
    // Derived
    parameter int unsigned Passes     = NumLanes / Lanes,
    parameter int unsigned PassW      = Passes > 1 ? $clog2(Passes) : 1,
    parameter int unsigned ChunkBytes = Lanes * LaneBits / 8
) (
    input  perm_op_e                       op_i,
    // Instruction fields, some unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  perm_instr_t                    instr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  beat_idx_t                      beat_i,
    input  beat_idx_t                      last_beat_i,
    input  logic        [       PassW-1:0] pass_i,
    input  logic        [        Vlen-1:0] mask_i,
    input  vrf_rd_rsp_t                    src_i,
    input  vl_t                            count_i,
    output logic                           src_pop_o,
    output logic                           src_poison_o,
    output logic        [8*ChunkBytes-1:0] data_o,
    output vl_t                            count_o
);

  // One slot per element of the pass at SEW 8
  localparam int unsigned Slots = ChunkBytes;
  localparam int unsigned SlotsLog = $clog2(Slots);

  // --------------------------------------------------------------------------
  // Source bits
  // --------------------------------------------------------------------------

  // Element g * E of viota.m sits at bit g * E of the mask, and E source
  // bits are taken from the mask beat at the head of the stream.
  logic             index;
  logic             last_pass;
  vl_t              chunk_index;
  vl_t              first_elem;
  logic [      7:0] bit_offset;
  logic [Slots-1:0] bits;
  logic [Slots-1:0] active;
  logic             src_used;

  always_comb begin
    index = (op_i == PermId);
    last_pass = Passes == 1 || pass_i == PassW'(Passes - 1);
    chunk_index = (vl_t'(beat_i) * vl_t'(Passes)) | vl_t'(pass_i);
    first_elem = chunk_index << (3'(SlotsLog) - 3'(instr_i.sew));
    bit_offset = first_elem[7:0];
    bits = Slots'(src_i.data >> bit_offset);
    active = instr_i.masked ? Slots'(mask_i >> first_elem) : '1;
    src_used = (op_i == PermIota) && (first_elem < instr_i.vl);
    src_pop_o    = (op_i == PermIota) &&
                   ((8'(bit_offset + (8'(Slots) >> instr_i.sew)) == 8'd0) ||
                    ((beat_i == last_beat_i) && last_pass));
    src_poison_o = src_used && src_i.poison[bit_offset[7:6]];
  end

  // --------------------------------------------------------------------------
  // Counted bits
  // --------------------------------------------------------------------------

  logic [Slots-1:0] counted;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      automatic vl_t elem = first_elem + vl_t'(slot);
      counted[slot] = bits[slot] && active[slot] && (elem < instr_i.vl) &&
                      (slot < (Slots >> instr_i.sew));
    end
  end

  // --------------------------------------------------------------------------
  // Exclusive prefix sum
  // --------------------------------------------------------------------------

  // Kogge-Stone over the slots, one adder level per doubling
  logic [Slots-1:0][SlotsLog:0] inclusive;
  logic [Slots-1:0][SlotsLog:0] stage;
  vl_t  [Slots-1:0]             value;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      inclusive[slot] = (SlotsLog + 1)'(counted[slot]);
    end
    for (int unsigned level = 0; level < SlotsLog; level++) begin
      stage = inclusive;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (slot >= (1 << level)) begin
          inclusive[slot] = stage[slot] + stage[slot-(1<<level)];
        end
      end
    end

    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (index) begin
        value[slot] = first_elem + vl_t'(slot);
      end else if (slot == 0) begin
        value[slot] = count_i;
      end else begin
        value[slot] = count_i + vl_t'(inclusive[slot-1]);
      end
    end
  end

  assign count_o = count_i + vl_t'(inclusive[Slots-1]);

  // --------------------------------------------------------------------------
  // Element placement
  // --------------------------------------------------------------------------

  // Values are zero-extended at SEW 16 and above and keep their low byte
  // at SEW 8.
  always_comb begin
    data_o = '0;
    unique case (instr_i.sew)
      Ew8: begin
        for (int unsigned slot = 0; slot < Slots; slot++) begin
          data_o[8*slot+:8] = value[slot][7:0];
        end
      end
      Ew16: begin
        for (int unsigned slot = 0; slot < Slots / 2; slot++) begin
          data_o[16*slot+:16] = 16'(value[slot]);
        end
      end
      Ew32: begin
        for (int unsigned slot = 0; slot < Slots / 4; slot++) begin
          data_o[32*slot+:32] = 32'(value[slot]);
        end
      end
      default: begin
        for (int unsigned slot = 0; slot < Slots / 8; slot++) begin
          data_o[64*slot+:64] = 64'(value[slot]);
        end
      end
    endcase
  end

endmodule

// ============================================================================
// ncv_perm_iota.sv
// Prefix count and element index for one beat
// ============================================================================

module ncv_perm_iota
  import ncv_pkg::*;
(
    input  logic                     index_i,
    input  eew_e                     sew_i,
    input  vl_t                      first_elem_i,
    input  vl_t                      vl_i,
    input  logic  [MaxBeatElems-1:0] bits_i,
    input  logic  [MaxBeatElems-1:0] active_i,
    input  vl_t                      count_i,
    output beat_t                    data_o,
    output vl_t                      count_o
);

  localparam int unsigned Slots = MaxBeatElems;
  localparam int unsigned SlotsLog = $clog2(Slots);

  // --------------------------------------------------------------------------
  // Counted bits
  // --------------------------------------------------------------------------

  logic [Slots-1:0] counted;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      automatic vl_t elem = first_elem_i + vl_t'(slot);
      counted[slot] = bits_i[slot] && active_i[slot] && (elem < vl_i) && (slot < (Slots >> sew_i));
    end
  end

  // --------------------------------------------------------------------------
  // Exclusive prefix sum
  // --------------------------------------------------------------------------

  // Kogge-Stone over 32 slots, five adder levels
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
      if (index_i) begin
        value[slot] = first_elem_i + vl_t'(slot);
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
    unique case (sew_i)
      Ew8: begin
        for (int unsigned slot = 0; slot < BeatBytes; slot++) begin
          data_o[8*slot+:8] = value[slot][7:0];
        end
      end
      Ew16: begin
        for (int unsigned slot = 0; slot < BeatBytes / 2; slot++) begin
          data_o[16*slot+:16] = 16'(value[slot]);
        end
      end
      Ew32: begin
        for (int unsigned slot = 0; slot < BeatBytes / 4; slot++) begin
          data_o[32*slot+:32] = 32'(value[slot]);
        end
      end
      default: begin
        for (int unsigned slot = 0; slot < BeatBytes / 8; slot++) begin
          data_o[64*slot+:64] = 64'(value[slot]);
        end
      end
    endcase
  end

endmodule

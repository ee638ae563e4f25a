// ============================================================================
// ncv_fpu_cvt.sv
// Lane FP and integer conversions, two-stage pipe
// ============================================================================

// Kept whole through synthesis, like the lane FMA
(* keep_hierarchy *)
module ncv_fpu_cvt
  import ncv_pkg::*;
  import ncv_fpu_cvt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Every stage advances when enable_i is high and holds otherwise
    input logic enable_i,

    input logic           valid_i,
    input fpu_op_e        op_i,
    input eew_e           sew_i,
    input logic    [ 2:0] rm_i,
    input logic    [63:0] a_i,

    output logic             valid_o,
    output logic [63:0]      result_o,
    // Index 0 is the only or the low element, index 1 the high element
    output logic [ 1:0][4:0] flags_o
);

  localparam int unsigned NumStages = 2;

  // Placement of the two slot results in the lane word
  typedef enum logic [1:0] {
    PackWhole,
    PackPair,
    PackHalves
  } pack_e;

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ShapeSingle,
    ShapeWiden,
    ShapeNarrow
  } shape_e;

  cvt_ctrl_t ctrl;
  shape_e    shape;
  logic      supported;
  logic      pair;
  pack_e     pack;
  eew_e      wide_eew;

  always_comb begin
    wide_eew = (sew_i == Ew16) ? Ew32 : Ew64;
    shape = ShapeSingle;
    ctrl = '{
        src_float: 1'b0,
        src_signed: 1'b0,
        src_eew: sew_i,
        dst_float: 1'b0,
        dst_signed: 1'b0,
        dst_eew: sew_i,
        rm: rm_i,
        odd: 1'b0
    };
    case (op_i)
      FpuCvtXuF: ctrl.src_float = 1'b1;
      FpuCvtXF: {ctrl.src_float, ctrl.dst_signed} = 2'b11;
      FpuCvtRtzXuF: {ctrl.src_float, ctrl.rm} = {1'b1, RmRtz};
      FpuCvtRtzXF: {ctrl.src_float, ctrl.dst_signed, ctrl.rm} = {2'b11, RmRtz};
      FpuCvtFXu: ctrl.dst_float = 1'b1;
      FpuCvtFX: {ctrl.dst_float, ctrl.src_signed} = 2'b11;
      FpuWcvtXuF: {shape, ctrl.src_float} = {ShapeWiden, 1'b1};
      FpuWcvtXF: {shape, ctrl.src_float, ctrl.dst_signed} = {ShapeWiden, 2'b11};
      FpuWcvtRtzXuF: {shape, ctrl.src_float, ctrl.rm} = {ShapeWiden, 1'b1, RmRtz};
      FpuWcvtRtzXF: {shape, ctrl.src_float, ctrl.dst_signed, ctrl.rm} = {ShapeWiden, 2'b11, RmRtz};
      FpuWcvtFXu: {shape, ctrl.dst_float} = {ShapeWiden, 1'b1};
      FpuWcvtFX: {shape, ctrl.dst_float, ctrl.src_signed} = {ShapeWiden, 2'b11};
      FpuWcvtFF: {shape, ctrl.src_float, ctrl.dst_float} = {ShapeWiden, 2'b11};
      FpuNcvtXuF: {shape, ctrl.src_float} = {ShapeNarrow, 1'b1};
      FpuNcvtXF: {shape, ctrl.src_float, ctrl.dst_signed} = {ShapeNarrow, 2'b11};
      FpuNcvtRtzXuF: {shape, ctrl.src_float, ctrl.rm} = {ShapeNarrow, 1'b1, RmRtz};
      FpuNcvtRtzXF: {shape, ctrl.src_float, ctrl.dst_signed, ctrl.rm} = {ShapeNarrow, 2'b11, RmRtz};
      FpuNcvtFXu: {shape, ctrl.dst_float} = {ShapeNarrow, 1'b1};
      FpuNcvtFX: {shape, ctrl.dst_float, ctrl.src_signed} = {ShapeNarrow, 2'b11};
      FpuNcvtFF: {shape, ctrl.src_float, ctrl.dst_float} = {ShapeNarrow, 2'b11};
      FpuNcvtRodFF:
      {shape, ctrl.src_float, ctrl.dst_float, ctrl.rm, ctrl.odd} = {
        ShapeNarrow, 2'b11, RmRtz, 1'b1
      };
      default: ;
    endcase
    if (shape == ShapeWiden) ctrl.dst_eew = wide_eew;
    if (shape == ShapeNarrow) ctrl.src_eew = wide_eew;
  end

  // FP16 on either side is not built, nor are 8-bit integers
  always_comb begin
    supported = 1'b0;
    pair      = 1'b0;
    pack      = PackWhole;
    if (op_i inside {FpuCvtXuF, FpuCvtXF, FpuCvtRtzXuF, FpuCvtRtzXF, FpuCvtFXu, FpuCvtFX}) begin
      supported = sew_i inside {Ew32, Ew64};
      pair      = sew_i == Ew32;
      pack      = pair ? PackPair : PackWhole;
    end else if (op_i inside {FpuWcvtFXu, FpuWcvtFX}) begin
      supported = sew_i inside {Ew16, Ew32};
      pair      = sew_i == Ew16;
      pack      = pair ? PackPair : PackWhole;
    end else if (op_i inside {FpuWcvtXuF, FpuWcvtXF, FpuWcvtRtzXuF, FpuWcvtRtzXF, FpuWcvtFF}) begin
      supported = sew_i == Ew32;
    end else if (op_i inside {FpuNcvtXuF, FpuNcvtXF, FpuNcvtRtzXuF, FpuNcvtRtzXF}) begin
      supported = sew_i inside {Ew16, Ew32};
      pair      = sew_i == Ew16;
      pack      = pair ? PackHalves : PackWhole;
    end else if (op_i inside {FpuNcvtFXu, FpuNcvtFX, FpuNcvtFF, FpuNcvtRodFF}) begin
      supported = sew_i == Ew32;
    end
  end

  // --------------------------------------------------------------------------
  // Stage control
  // --------------------------------------------------------------------------

  logic  [NumStages-1:0] valid_q;
  logic  [NumStages-1:0] pair_q;
  pack_e [NumStages-1:0] pack_q;
  logic  [NumStages-1:0] stage_in_valid;
  logic  [NumStages-1:0] stage_in_pair;
  logic  [NumStages-1:0] load;

  assign stage_in_valid = {valid_q[NumStages-2:0], valid_i};
  assign stage_in_pair  = {pair_q[NumStages-2:0], pair};
  assign load           = {NumStages{enable_i}} & stage_in_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (enable_i) begin
      valid_q <= stage_in_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int stage = 0; stage < NumStages; stage++) begin
      if (load[stage]) begin
        pair_q[stage] <= stage_in_pair[stage];
        pack_q[stage] <= (stage == 0) ? pack : pack_q[stage-1];
      end
    end
  end

  assign valid_o = valid_q[NumStages-1];

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------

  // The low slot takes the low element of every shape and reads it from the
  // low bits of a_i. The high slot runs only for element pairs.
  logic [31:0] high_value;
  logic [63:0] low_result;
  logic [31:0] high_result;
  logic [ 4:0] low_flags;
  logic [ 4:0] high_flags;

  assign high_value = (shape == ShapeWiden) ? {16'b0, a_i[31:16]} : a_i[63:32];

  ncv_fpu_cvt_slot #(
      .Width(64)
  ) u_low (
      .clk_i   (clk_i),
      .load_i  (load),
      .ctrl_i  (ctrl),
      .value_i (a_i),
      .result_o(low_result),
      .flags_o (low_flags)
  );

  ncv_fpu_cvt_slot #(
      .Width(32)
  ) u_high (
      .clk_i   (clk_i),
      .load_i  (load & stage_in_pair),
      .ctrl_i  (ctrl),
      .value_i (high_value),
      .result_o(high_result),
      .flags_o (high_flags)
  );

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------

  always_comb begin
    case (pack_q[NumStages-1])
      PackPair: result_o = {high_result, low_result[31:0]};
      PackHalves: result_o = {32'b0, high_result[15:0], low_result[15:0]};
      default: result_o = low_result;
    endcase
  end

  assign flags_o[0] = low_flags;
  assign flags_o[1] = pair_q[NumStages-1] ? high_flags : '0;

`ifndef SYNTHESIS
  a_supported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> supported);

  // The output holds while the pipe is stalled
  a_hold_on_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i |=> $stable(
      {valid_o, result_o, flags_o}
  ));

  a_known_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_o));

  a_known_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(
      {result_o, flags_o}
  ));
`endif

endmodule

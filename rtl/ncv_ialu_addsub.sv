// ============================================================================
// ncv_ialu_addsub.sv
// Carry-split sub-word adder
// ============================================================================

// One carry chain over the whole word. A control bit sits below every unit.
// Setting both operand bits of that slot to the unit's carry-in starts a new
// element, and setting them to one and zero passes the carry from below. The
// slot's sum bit then reads back the carry out of the unit beneath it.
module ncv_ialu_addsub #(
    parameter int unsigned Width = 64,
    parameter int unsigned Unit  = 8
) (
    input  logic [     Width-1:0] a_i,
    input  logic [     Width-1:0] b_i,
    input  logic [           1:0] size_i,
    input  logic [Width/Unit-1:0] carry_i,
    output logic [     Width-1:0] sum_o,
    output logic [Width/Unit-1:0] carry_o
);

  localparam int unsigned Units = Width / Unit;
  localparam int unsigned SlotBits = Unit + 1;
  localparam int unsigned ExtBits = Units * SlotBits;

  logic [  Units-1:0] split;
  logic [  Units-1:0] slot_a;
  logic [  Units-1:0] slot_b;
  logic [ExtBits-1:0] ext_a;
  logic [ExtBits-1:0] ext_b;
  logic [  ExtBits:0] ext_sum;

  // --------------------------------------------------------------------------
  // Boundary slots
  // --------------------------------------------------------------------------

  for (genvar u = 0; u < Units; u++) begin : gen_slot
    localparam logic [3:0] SplitBySize = {u % 8 == 0, u % 4 == 0, u % 2 == 0, 1'b1};

    assign split[u]                  = SplitBySize[size_i];
    assign slot_a[u]                 = split[u] ? carry_i[u] : 1'b1;
    assign slot_b[u]                 = split[u] ? carry_i[u] : 1'b0;

    assign ext_a[u*SlotBits]         = slot_a[u];
    assign ext_b[u*SlotBits]         = slot_b[u];
    assign ext_a[u*SlotBits+1+:Unit] = a_i[u*Unit+:Unit];
    assign ext_b[u*SlotBits+1+:Unit] = b_i[u*Unit+:Unit];
    assign sum_o[u*Unit+:Unit]       = ext_sum[u*SlotBits+1+:Unit];
  end

  // --------------------------------------------------------------------------
  // Single carry chain
  // --------------------------------------------------------------------------

  assign ext_sum = {1'b0, ext_a} + {1'b0, ext_b};

  for (genvar u = 0; u < Units - 1; u++) begin : gen_carry
    assign carry_o[u] = ext_sum[(u+1)*SlotBits] ^ slot_a[u+1] ^ slot_b[u+1];
  end
  assign carry_o[Units-1] = ext_sum[ExtBits];

endmodule

// ============================================================================
// ncv_perm_slide.sv
// Slide window and two-beat funnel
// ============================================================================

module ncv_perm_slide
  import ncv_pkg::*;
#(
    parameter int unsigned CursorW    = 7,
    parameter int unsigned Lanes      = NumLanes,
    // Derived
    parameter int unsigned Passes     = NumLanes / Lanes,
    parameter int unsigned PassW      = Passes > 1 ? $clog2(Passes) : 1,
    parameter int unsigned ChunkBytes = Lanes * LaneBits / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Start of an instruction, then the priming read and each slide step
    input logic                      load_i,
    input logic signed [CursorW-1:0] cursor_i,
    input logic        [        4:0] shift_i,
    input logic                      prime_i,
    input logic                      step_i,
    input beat_idx_t                 last_beat_i,
    input logic        [  PassW-1:0] pass_i,

    input logic        src_valid_i,
    input vrf_rd_rsp_t src_i,

    output logic prime_read_o,
    output logic high_in_o,

    // Destination bytes of the current pass
    output logic [8*ChunkBytes-1:0] data_o,
    output logic [  ChunkBytes-1:0] poison_o
);

  localparam logic signed [CursorW-1:0] CursorOne = CursorW'(1);

  logic signed [   CursorW-1:0]      cursor_q;
  logic        [           4:0]      shift_q;
  beat_t                             window_q;
  lane_mask_t                        window_poison_q;

  // The window holds source beat cursor, and the beat after it streams in
  beat_t                             high_data;
  lane_mask_t                        high_poison;
  logic        [ChunkBytes-1:0][5:0] funnel_index;

  assign prime_read_o = (cursor_q >= 0) && (cursor_q <= $signed(CursorW'(last_beat_i)));
  assign high_in_o = ((cursor_q + CursorOne) >= 0) && ((cursor_q + CursorOne) <= $signed(
      CursorW'(last_beat_i)
  ));
  assign high_data = high_in_o ? src_i.data : '0;
  assign high_poison = high_in_o ? src_i.poison : '0;

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < ChunkBytes; byte_idx++) begin
      funnel_index[byte_idx] = 6'(shift_q) + 6'((32'(pass_i) * ChunkBytes) | byte_idx);
    end
  end

  ncv_perm_xbar #(
      .OutBytes(ChunkBytes)
  ) u_funnel (
      .low_i        (window_q),
      .low_poison_i (window_poison_q),
      .high_i       (high_data),
      .high_poison_i(high_poison),
      .index_i      (funnel_index),
      .zero_i       ('0),
      .data_o       (data_o),
      .poison_o     (poison_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q        <= '0;
      shift_q         <= '0;
      window_q        <= '0;
      window_poison_q <= '0;
    end else if (load_i) begin
      cursor_q        <= cursor_i;
      shift_q         <= shift_i;
      window_q        <= '0;
      window_poison_q <= '0;
    end else if (prime_i) begin
      if (!prime_read_o) begin
        window_q        <= '0;
        window_poison_q <= '0;
      end else if (src_valid_i) begin
        window_q        <= src_i.data;
        window_poison_q <= src_i.poison;
      end
    end else if (step_i) begin
      window_q        <= high_data;
      window_poison_q <= high_poison;
      cursor_q        <= cursor_q + CursorOne;
    end
  end

endmodule

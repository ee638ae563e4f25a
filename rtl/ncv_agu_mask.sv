// ============================================================================
// ncv_agu_mask.sv
// Mask read and element activity
// ============================================================================

module ncv_agu_mask
  import ncv_pkg::*;
#(
    parameter int unsigned WinBeats = MaxGroup * BeatsPerReg + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Instruction start and drop
    input logic            start_i,
    input logic            masked_i,
    input logic [Vlen-1:0] window_i,
    input logic            stop_i,

    // Current instruction
    input logic        read_i,
    input preg_t       v0_preg_i,
    input eew_e        eew_i,
    input logic  [4:0] base_offset_i,

    // v0 beats through the unit's VRF read port
    output logic        rd_valid_o,
    output vrf_rd_req_t rd_req_o,
    input  logic        rd_gnt_i,
    input  logic        rd_rsp_valid_i,
    input  vrf_rd_rsp_t rd_rsp_i,

    // Activity, valid from ready_o on
    output logic                     ready_o,
    output logic [         Vlen-1:0] mask_o,
    output logic [Vlen/LaneBits-1:0] word_poison_o,
    output logic [Vlen/LaneBits-1:0] word_live_poison_o,
    output logic [         Vlen-1:0] live_o,
    output logic [         Vlen-1:0] poison_o,
    output logic [     WinBeats-1:0] beat_live_o,
    output logic [     WinBeats-1:0] beat_poison_o
);

  localparam int unsigned MaskWords = Vlen / LaneBits;
  localparam int unsigned GroupBytes = MaxGroup * Vlen / 8;
  localparam int unsigned Chunks = GroupBytes / BeatBytes;

  // ==========================================================================
  // Mask read
  // ==========================================================================

  typedef struct packed {
    logic valid;
    logic beat;
  } rd_track_t;

  rd_track_t [VrfReadLatency-1:0] rd_pipe_q;
  logic      [               1:0] rd_count_q;
  logic      [               1:0] rsp_count_q;
  logic                           calc_q;
  logic                           ready_q;
  logic      [          Vlen-1:0] mask_q;
  logic      [     MaskWords-1:0] word_poison_q;
  logic      [     MaskWords-1:0] word_live_poison_q;
  logic      [          Vlen-1:0] live_q;
  logic      [      WinBeats-1:0] beat_live_q;
  logic      [      WinBeats-1:0] beat_poison_q;
  logic                           rd_fire;
  logic                           rsp_take;

  assign rd_valid_o    = read_i && (rd_count_q != 2'd2);
  assign rd_req_o.preg = v0_preg_i;
  assign rd_req_o.beat = rd_count_q[0];
  assign rd_fire       = rd_valid_o && rd_gnt_i && !stop_i;
  assign rsp_take      = rd_pipe_q[VrfReadLatency-1].valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pipe_q   <= '0;
      rd_count_q  <= '0;
      rsp_count_q <= '0;
      calc_q      <= 1'b0;
      ready_q     <= 1'b0;
    end else begin
      rd_pipe_q <= {
        rd_pipe_q[VrfReadLatency-2:0], rd_track_t'{valid: rd_fire, beat: rd_req_o.beat}
      };
      calc_q <= rsp_take && (rsp_count_q == 2'd1);
      if (calc_q) ready_q <= 1'b1;
      if (rd_fire) rd_count_q <= rd_count_q + 1'b1;
      if (rsp_take) rsp_count_q <= rsp_count_q + 1'b1;
      if (stop_i) begin
        rd_pipe_q <= '0;
        calc_q    <= 1'b0;
      end
      if (start_i) begin
        rd_count_q  <= '0;
        rsp_count_q <= '0;
        ready_q     <= !masked_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) begin
      if (rd_pipe_q[VrfReadLatency-1].beat) begin
        mask_q[Vlen-1:BeatBits]                <= rd_rsp_i.data;
        word_poison_q[MaskWords-1:MaskWords/2] <= rd_rsp_i.poison;
      end else begin
        mask_q[BeatBits-1:0]           <= rd_rsp_i.data;
        word_poison_q[MaskWords/2-1:0] <= rd_rsp_i.poison;
      end
    end
  end

  // ==========================================================================
  // Element and byte activity
  // ==========================================================================

  // An element whose mask bit sits in a poisoned word counts as active,
  // because it must fault rather than be skipped
  logic [      Vlen-1:0] elem_masked;
  logic [      Vlen-1:0] elem_poison;
  logic [GroupBytes-1:0] byte_live;
  logic [GroupBytes-1:0] byte_poison;
  logic [ BeatBytes-1:0] low_part;
  logic [  WinBeats-1:0] beat_live_d;
  logic [  WinBeats-1:0] beat_poison_d;
  logic [ MaskWords-1:0] word_live_poison_d;

  always_comb begin
    for (int e = 0; e < Vlen; e++) begin
      elem_poison[e] = live_q[e] && word_poison_q[e/LaneBits];
      elem_masked[e] = live_q[e] && (mask_q[e] || word_poison_q[e/LaneBits]);
    end
    for (int b = 0; b < GroupBytes; b++) begin
      byte_live[b]   = elem_masked[b>>eew_i];
      byte_poison[b] = elem_poison[b>>eew_i];
    end
    for (int j = 0; j < BeatBytes; j++) begin
      low_part[j] = (6'(j) + 6'(base_offset_i)) < 6'(BeatBytes);
    end
    for (int w = 0; w < MaskWords; w++) begin
      word_live_poison_d[w] = |elem_poison[LaneBits*w+:LaneBits];
    end
  end

  // Virtual beat v holds the top of data-group chunk v-1 and the bottom of
  // chunk v when the base is not aligned
  always_comb begin
    for (int v = 0; v < WinBeats; v++) begin
      beat_live_d[v]   = 1'b0;
      beat_poison_d[v] = 1'b0;
      if (v < Chunks) begin
        beat_live_d[v] |= |(byte_live[BeatBytes*v+:BeatBytes] & low_part);
        beat_poison_d[v] |= |(byte_poison[BeatBytes*v+:BeatBytes] & low_part);
      end
      if (v > 0) begin
        beat_live_d[v] |= |(byte_live[BeatBytes*(v-1)+:BeatBytes] & ~low_part);
        beat_poison_d[v] |= |(byte_poison[BeatBytes*(v-1)+:BeatBytes] & ~low_part);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      live_q             <= window_i;
      word_live_poison_q <= '0;
    end else if (calc_q) begin
      live_q             <= elem_masked;
      word_live_poison_q <= word_live_poison_d;
      beat_live_q        <= beat_live_d;
      beat_poison_q      <= beat_poison_d;
    end
  end

  assign ready_o            = ready_q;
  assign mask_o             = mask_q;
  assign word_poison_o      = word_poison_q;
  assign word_live_poison_o = word_live_poison_q;
  assign live_o             = live_q;
  assign poison_o           = elem_poison;
  assign beat_live_o        = beat_live_q;
  assign beat_poison_o      = beat_poison_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */

  mask_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_take |-> rd_rsp_valid_i);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

// ============================================================================
// ncv_perm_rdstream.sv
// Ordered beat reader for one VRF read port
// ============================================================================

module ncv_perm_rdstream
  import ncv_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    // Job: beats first .. last of a register group, in order
    input  logic                     job_valid_i,
    output logic                     job_ready_o,
    input  preg_t     [MaxGroup-1:0] job_preg_i,
    input  beat_idx_t                job_first_i,
    input  beat_idx_t                job_last_i,

    // VRF read port
    output logic        rd_valid_o,
    output vrf_rd_req_t rd_req_o,
    input  logic        rd_gnt_i,
    input  logic        rd_rsp_valid_i,
    input  vrf_rd_rsp_t rd_rsp_i,

    // Returned beats
    output logic        data_valid_o,
    input  logic        data_ready_i,
    output vrf_rd_rsp_t data_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  logic                           active_q;
  preg_t     [      MaxGroup-1:0] preg_q;
  beat_idx_t                      beat_q;
  beat_idx_t                      last_q;
  logic      [VrfReadLatency-1:0] live_q;
  logic      [        CountW-1:0] fifo_count;
  logic      [          CountW:0] in_flight;
  logic                           credit;
  logic                           grant;
  logic                           fifo_push;
  logic                           fifo_space;

  // --------------------------------------------------------------------------
  // Request side
  // --------------------------------------------------------------------------

  always_comb begin
    in_flight = '0;
    for (int unsigned stage = 0; stage < VrfReadLatency; stage++) begin
      in_flight = in_flight + (CountW + 1)'(live_q[stage]);
    end
  end

  assign credit        = ((CountW + 1)'(fifo_count) + in_flight) < (CountW + 1)'(Depth);
  assign rd_valid_o    = active_q && credit && !abort_i;
  assign rd_req_o.preg = preg_q[beat_q[BeatIdxW-1:1]];
  assign rd_req_o.beat = beat_q[0];
  assign grant         = rd_valid_o && rd_gnt_i;
  assign job_ready_o   = !active_q || (grant && (beat_q == last_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      preg_q   <= '0;
      beat_q   <= '0;
      last_q   <= '0;
    end else if (abort_i) begin
      active_q <= 1'b0;
    end else if (job_valid_i && job_ready_o) begin
      active_q <= 1'b1;
      preg_q   <= job_preg_i;
      beat_q   <= job_first_i;
      last_q   <= job_last_i;
    end else if (grant) begin
      if (beat_q == last_q) begin
        active_q <= 1'b0;
      end else begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Response side
  // --------------------------------------------------------------------------

  // Responses granted before an abort still arrive and are dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (abort_i) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[VrfReadLatency-2:0], grant};
    end
  end

  assign fifo_push = rd_rsp_valid_i && live_q[VrfReadLatency-1] && !abort_i;

  ncv_fifo #(
      .Depth(Depth),
      .T    (vrf_rd_rsp_t)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (abort_i),
      .push_valid_i(fifo_push),
      .push_ready_o(fifo_space),
      .push_data_i (rd_rsp_i),
      .pop_valid_o (data_valid_o),
      .pop_ready_i (data_ready_i),
      .pop_data_o  (data_o),
      .count_o     (fifo_count)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  response_expected_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    live_q[VrfReadLatency-1] |-> rd_rsp_valid_i
  );

  fifo_space_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_push |-> fifo_space);

  job_order_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    job_valid_i && job_ready_o |-> job_first_i <= job_last_i
  );
`endif

endmodule

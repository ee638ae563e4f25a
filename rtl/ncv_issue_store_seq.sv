// ============================================================================
// ncv_issue_store_seq.sv
// Store-data sequencer reading data groups in store order
// ============================================================================

module ncv_issue_store_seq
  import ncv_pkg::*;
  import ncv_issue_pkg::*;
#(
    parameter int unsigned Stores    = 4,
    parameter int unsigned BeatDepth = NcvCfg.stream_beats
) (
    input logic clk_i,
    input logic rst_ni,

    // Stores handed to the AGU
    input  logic        push_i,
    input  store_desc_t push_desc_i,
    output logic        ready_o,

    input flush_t                   flush_i,
    input preg_vec_t                stored0_i,
    input preg_vec_t                stored1_i,
    input vrf_wb_t   [NumBanks-1:0] wb_i,

    // VRF read port
    output logic        rd_valid_o,
    output vrf_rd_req_t rd_req_o,
    input  logic        rd_gnt_i,
    input  logic        rd_rsp_valid_i,
    input  vrf_rd_rsp_t rd_rsp_i,

    // Data beats to the memory unit
    output logic        beat_valid_o,
    input  logic        beat_ready_i,
    output store_beat_t beat_o
);

  localparam int unsigned Lat = VrfReadLatency;
  localparam int unsigned StoreCntW = $clog2(Stores + 1);
  localparam int unsigned StoreIdxW = $clog2(Stores);
  localparam int unsigned BeatCntW = $clog2(BeatDepth + 1);
  localparam int unsigned SumW = $clog2(BeatDepth + Lat + 1);

  typedef struct packed {
    rob_id_t   rob_id;
    beat_idx_t beat;
    logic      last;
  } flight_t;

  // --------------------------------------------------------------------------
  // Pending stores
  // --------------------------------------------------------------------------

  // The registers of the head are read through desc_preg
  /* verilator lint_off UNUSEDSIGNAL */
  store_desc_t                 cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [StoreIdxW-1:0] cur_idx;
  store_desc_t [   Stores-1:0] descs;
  logic        [   Stores-1:0] desc_discard;
  logic        [StoreCntW-1:0] desc_count;
  logic                        cur_valid;
  logic                        desc_head_valid;
  logic                        cur_discard;
  logic                        desc_pop;

  for (genvar idx = 0; idx < Stores; idx++) begin : g_desc_discard
    assign desc_discard[idx] = flush_hits(flush_i, descs[idx].rob_id);
  end

  // The head is read only once it is stored, which keeps the AGU handshake
  // off the read request path
  assign ready_o     = desc_count < StoreCntW'(Stores);
  assign cur_valid   = desc_head_valid;
  assign cur_discard = flush_hits(flush_i, cur.rob_id);

  ncv_issue_fifo #(
      .Depth      (Stores),
      .data_t     (store_desc_t),
      .FallThrough(1'b0)
  ) u_desc_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i),
      .push_data_i (push_desc_i),
      .pop_i       (desc_pop),
      .head_valid_o(desc_head_valid),
      .head_o      (cur),
      .head_idx_o  (cur_idx),
      .count_o     (desc_count),
      .entries_o   (descs),
      .discard_i   (desc_discard)
  );

  // --------------------------------------------------------------------------
  // Read requests
  // --------------------------------------------------------------------------

  count_t                   beat_q;
  beat_idx_t                beat_idx;
  preg_t                    preg;
  preg_t     [  Stores-1:0] desc_preg;
  logic      [  Stores-1:0] desc_written;
  logic                     written;
  logic                     last_beat;
  logic                     gnt;
  logic      [BeatCntW-1:0] out_count;
  logic      [    SumW-1:0] in_flight;
  logic      [     Lat-1:0] flight_valid_q;
  flight_t   [     Lat-1:0] flight_q;

  assign beat_idx  = beat_idx_t'(beat_q);
  assign last_beat = beat_q == cur.beats - count_t'(1);

  // Every stored descriptor looks up its beat, and the head is picked after,
  // which keeps the hole search of the FIFO off the scoreboard lookup
  for (genvar idx = 0; idx < Stores; idx++) begin : g_desc_written
    assign desc_preg[idx] = descs[idx].pregs[beat_idx[3:1]];
    assign desc_written[idx] = beat_written(
        stored0_i, stored1_i, wb_i, desc_preg[idx], beat_idx[0]
    );
  end

  assign preg    = desc_preg[cur_idx];
  assign written = desc_written[cur_idx];

  always_comb begin
    in_flight = '0;
    for (int stage = 0; stage < Lat; stage++) in_flight += SumW'(flight_valid_q[stage]);
  end

  assign rd_valid_o    = cur_valid && written && (SumW'(out_count) + in_flight < SumW'(BeatDepth));
  assign rd_req_o.preg = preg;
  assign rd_req_o.beat = beat_idx[0];
  assign gnt           = rd_valid_o && rd_gnt_i;
  assign desc_pop      = gnt && last_beat && !cur_discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (cur_valid && cur_discard) begin
      beat_q <= '0;
    end else if (gnt) begin
      beat_q <= last_beat ? '0 : beat_q + count_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_valid_q <= '0;
      flight_q       <= '0;
    end else begin
      flight_valid_q[0]  <= gnt && !cur_discard;
      flight_q[0].rob_id <= cur.rob_id;
      flight_q[0].beat   <= beat_idx;
      flight_q[0].last   <= last_beat;
      for (int stage = 1; stage < Lat; stage++) begin
        flight_valid_q[stage] <= flight_valid_q[stage-1] && !flush_hits(
            flush_i, flight_q[stage-1].rob_id
        );
        flight_q[stage] <= flight_q[stage-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Returned beats
  // --------------------------------------------------------------------------

  logic                        push_beat;
  store_beat_t                 push_data;
  store_beat_t                 head;
  logic                        head_valid;
  store_beat_t [BeatDepth-1:0] beats;
  logic        [BeatDepth-1:0] beat_discard;

  assign push_beat        = flight_valid_q[Lat-1] && !flush_hits(flush_i, flight_q[Lat-1].rob_id);
  assign push_data.rob_id = flight_q[Lat-1].rob_id;
  assign push_data.beat   = flight_q[Lat-1].beat;
  assign push_data.last   = flight_q[Lat-1].last;
  assign push_data.data   = rd_rsp_i.data;
  assign push_data.poison = rd_rsp_i.poison;

  for (genvar idx = 0; idx < BeatDepth; idx++) begin : g_beat_discard
    assign beat_discard[idx] = flush_hits(flush_i, beats[idx].rob_id);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ncv_issue_fifo #(
      .Depth (BeatDepth),
      .data_t(store_beat_t)
  ) u_beat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_beat),
      .push_data_i (push_data),
      .pop_i       (beat_valid_o && beat_ready_i),
      .head_valid_o(head_valid),
      .head_o      (head),
      .head_idx_o  (),
      .count_o     (out_count),
      .entries_o   (beats),
      .discard_i   (beat_discard)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign beat_valid_o = head_valid && !flush_hits(flush_i, head.rob_id);
  assign beat_o       = head;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (push_i |-> ready_o)
  else $error("store pushed with no room");

  assert property (rd_gnt_i |-> rd_valid_o)
  else $error("store data grant without a request");

  assert property (flight_valid_q[Lat-1] |-> rd_rsp_valid_i)
  else $error("VRF response missing for a store data read");

  assert property (cur_valid |-> cur.beats != '0 && cur.beats <= count_t'(MaxGroupBeats))
  else $error("store data group size out of range");

  assert property (beat_valid_o && !beat_ready_i |=> flush_i.valid || beat_valid_o)
  else $error("store beat withdrawn before acceptance");

  assert property (beat_valid_o && !beat_ready_i |=> flush_i.valid || $stable(beat_o))
  else $error("store beat changed before acceptance");
`endif

endmodule

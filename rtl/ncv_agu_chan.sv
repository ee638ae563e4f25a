// ============================================================================
// ncv_agu_chan.sv
// Address unit channel to the memory engines
// ============================================================================

module ncv_agu_chan
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input flush_t flush_i,

    // Header of the current instruction
    input  logic      hdr_valid_i,
    input  logic      drop_i,
    input  lsu_insn_t hdr_i,
    output logic      hdr_fire_o,

    // Generated and parked requests
    output logic     free_o,
    input  logic     gen_valid_i,
    input  lsu_req_t gen_req_i,
    input  logic     miss_valid_i,
    input  lsu_req_t miss_req_i,
    output logic     miss_take_o,
    output logic     load_last_o,
    output logic     load_fault_o,

    // Memory engines
    output logic      lsu_req_valid_o,
    input  logic      lsu_req_ready_i,
    output lsu_xfer_t lsu_req_o
);

  logic     out_valid_q;
  lsu_req_t out_q;
  logic     out_flushed;
  logic     out_load;
  lsu_req_t out_d;
  logic     hdr_show;

  // The header is driven straight from the current instruction, so the
  // first burst is generated in the cycle it goes out and is sent in the
  // next. Holding it in the output register would add a cycle before the
  // first AR.
  //
  // A transfer stays valid in the cycle of a flush that hits it, and the
  // memory engines take and drop it then. Lowering valid in that cycle
  // would withdraw a transfer under a stalled ready.
  assign out_flushed     = out_valid_q && flush_hits(flush_i, out_q.rob_id);
  assign hdr_show        = hdr_valid_i && !out_valid_q;
  assign hdr_fire_o      = hdr_show && !drop_i && lsu_req_ready_i;
  assign free_o          = !out_valid_q || lsu_req_ready_i || out_flushed;

  assign miss_take_o     = miss_valid_i && free_o && !drop_i;
  assign out_load        = miss_take_o || gen_valid_i;
  assign out_d           = miss_take_o ? miss_req_i : gen_req_i;
  assign load_last_o     = out_load && out_d.last;
  assign load_fault_o    = out_load && out_d.fault;

  assign lsu_req_valid_o = out_valid_q || hdr_show;

  always_comb begin
    lsu_req_o         = '0;
    lsu_req_o.is_insn = !out_valid_q;
    lsu_req_o.insn    = hdr_i;
    lsu_req_o.req     = out_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (out_flushed || lsu_req_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= out_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */

  logic    chan_open_q;
  rob_id_t chan_rob_q;
  rob_id_t chan_xfer_rob;
  logic    chan_flushed;

  assign chan_xfer_rob = lsu_req_o.is_insn ? lsu_req_o.insn.rob_id : lsu_req_o.req.rob_id;
  assign chan_flushed  = flush_hits(flush_i, chan_xfer_rob);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_open_q <= 1'b0;
      chan_rob_q  <= '0;
    end else begin
      if (chan_open_q && flush_hits(flush_i, chan_rob_q)) chan_open_q <= 1'b0;
      if (lsu_req_valid_o && lsu_req_ready_i && !chan_flushed) begin
        if (lsu_req_o.is_insn) begin
          chan_open_q <= 1'b1;
          chan_rob_q  <= lsu_req_o.insn.rob_id;
        end else if (lsu_req_o.req.last) begin
          chan_open_q <= 1'b0;
        end
      end
    end
  end

  // Only the half named by is_insn is defined. The transfer may change only
  // in the cycle after a flush.
  lsu_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_req_valid_o && !lsu_req_ready_i && !flush_i.valid |=> lsu_req_valid_o && $stable(
      lsu_req_o.is_insn
  ) && (lsu_req_o.is_insn ? $stable(
      lsu_req_o.insn
  ) : $stable(
      lsu_req_o.req
  )));

  flushed_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_req_valid_o && chan_flushed |-> lsu_req_ready_i);

  header_between_insns_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_req_valid_o && lsu_req_o.is_insn |-> !chan_open_q || flush_hits(
      flush_i, chan_rob_q
  ));

  request_inside_insn_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_req_valid_o && !lsu_req_o.is_insn |-> chan_open_q && (lsu_req_o.req.rob_id == chan_rob_q));

  single_out_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(miss_take_o && gen_valid_i));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

// ============================================================================
// ncv_mem_wwalk.sv
// Element walk of walked store W jobs
// ============================================================================

module ncv_mem_wwalk
  import ncv_pkg::*;
  import ncv_mem_pkg::*;
#(
    parameter  ncv_cfg_t    Cfg     = NcvCfg,
    localparam int unsigned StBeatW = $clog2(Cfg.store_beats)
) (
    input logic clk_i,
    input logic rst_ni,

    // Head W job
    input st_walk_t            walk_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input st_info_t            info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input vl_t                 lim_i,
    input logic     [     1:0] beats_m1_i,
    input logic     [     1:0] beat_i,
    input logic     [Vlen-1:0] mask_i,
    input logic                step_i,

    // Current field element
    output logic signed [        7:0] pos_o,
    output logic                      active_o,
    output logic        [StBeatW-1:0] beat_o,
    output logic        [        4:0] src_o,

    // Beat and job end
    output logic next_beat_o,
    output logic beat_end_o,
    output logic end_o
);

  // One field element per cycle. The walk of a job starts from the element
  // named in the job without a setup cycle. s_start is the byte where the
  // current segment starts, relative to the current beat, and a field
  // element lies at s_start + (field << eew). A unit-stride segment burst
  // walks its beats in turn. Strided and indexed jobs are one beat, and a
  // strided job takes the next segment while it starts in the same block.
  logic                      s_started_q;
  vl_t                       s_elem_q;
  logic        [        2:0] s_field_q;
  logic signed [        7:0] s_start_q;
  vl_t                       s_elem;
  logic        [        2:0] s_field;
  logic signed [        7:0] s_start;
  logic signed [        7:0] s_pos;
  logic signed [        7:0] s_after;
  logic signed [        7:0] stride_next;
  logic signed [        7:0] run_next;
  logic                      s_field_last;
  logic                      s_elem_last;
  logic                      s_beat_last;
  logic                      s_active;
  logic        [StBeatW-1:0] s_beat;
  logic        [        4:0] s_src;
  vl_t                       n_elem;
  logic        [        2:0] n_field;
  logic signed [        7:0] n_start;
  logic                      n_beat;
  logic                      w_end;
  logic                      w_beat_end;

  always_comb begin
    s_elem = s_started_q ? s_elem_q : vl_t'(walk_i.elem);
    s_field = s_started_q ? s_field_q : walk_i.field;
    s_start = s_started_q ? s_start_q : walk_i.start;
    s_pos = s_start + 8'(8'(s_field) << info_i.eew);
    s_after = s_pos + 8'(8'd1 << info_i.eew);
    stride_next = s_start + 8'(signed'(info_i.stride_low));
    run_next = s_start + 8'((8'(info_i.nf) + 8'd1) << info_i.eew);
    s_field_last = s_field == info_i.nf;
    s_elem_last = s_elem + vl_t'(1) == info_i.vl;
    s_beat_last = beat_i == beats_m1_i;
    s_active     = s_elem >= vl_t'(info_i.vstart) && s_elem < lim_i
                   && (!info_i.masked || mask_i[s_elem[ElemW-1:0]]);
    s_beat       = StBeatW'((13'(s_elem) << info_i.eew) >> 5)
                   + StBeatW'(StBeatW'(s_field) << info_i.field_shift);
    s_src = 5'(s_elem << info_i.eew);
  end

  // Next field element, and whether the W beat (and the job) ends with
  // this one
  always_comb begin
    n_elem     = s_elem;
    n_field    = s_field;
    n_start    = s_start;
    n_beat     = 1'b0;
    w_beat_end = 1'b0;
    w_end      = 1'b0;
    if (s_after > 8'sd32 || (s_after == 8'sd32 && !s_field_last)) begin
      // The element, or the next field, goes on in the next block
      w_beat_end = 1'b1;
      if (info_i.walk == StSegUnit && !s_beat_last) begin
        n_beat  = 1'b1;
        n_start = s_start - 8'sd32;
        n_field = (s_after > 8'sd32) ? s_field : s_field + 3'd1;
      end else begin
        w_end = 1'b1;
      end
    end else if (!s_field_last) begin
      n_field = s_field + 3'd1;
    end else if (s_elem_last || info_i.walk == StIndexed) begin
      w_beat_end = 1'b1;
      w_end      = 1'b1;
    end else if (info_i.walk == StStrided) begin
      n_elem  = s_elem + vl_t'(1);
      n_field = '0;
      n_start = stride_next;
      if (!info_i.stride_small || stride_next < 8'sd0 || stride_next >= 8'sd32) begin
        w_beat_end = 1'b1;
        w_end      = 1'b1;
      end
    end else begin
      n_elem  = s_elem + vl_t'(1);
      n_field = '0;
      n_start = run_next;
      if (run_next == 8'sd32) begin
        w_beat_end = 1'b1;
        n_beat     = !s_beat_last;
        n_start    = '0;
        w_end      = s_beat_last;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_started_q <= 1'b0;
      s_elem_q    <= '0;
      s_field_q   <= '0;
      s_start_q   <= '0;
    end else if (step_i) begin
      s_started_q <= !w_end;
      s_elem_q    <= n_elem;
      s_field_q   <= n_field;
      s_start_q   <= n_start;
    end
  end

  assign pos_o       = s_pos;
  assign active_o    = s_active;
  assign beat_o      = s_beat;
  assign src_o       = s_src;
  assign next_beat_o = n_beat;
  assign beat_end_o  = w_beat_end;
  assign end_o       = w_end;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_walk_in_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_i |-> s_pos < 8'sd32 && s_after > 8'sd0)
  else $error("walked field element outside its W beat");

  a_walk_burst_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_i && w_end |-> s_beat_last)
  else $error("walk ended before the last beat of its burst");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

// ============================================================================
// ncv_mem_staq.sv
// Store address queue and walk start
// ============================================================================

module ncv_mem_staq
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
  import ncv_mem_pkg::*;
#(
    parameter  ncv_cfg_t    Cfg     = NcvCfg,
    localparam int unsigned AqDepth = Cfg.store_addr_entries,
    localparam int unsigned AqW     = $clog2(AqDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Request of the newest store. Only its address and walk fields are used.
    input logic               wr_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input lsu_req_t           req_i,
    input st_info_t           info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [   11:0] recip_i,
    input logic     [AqW-1:0] wr_addr_i,

    input  logic                   rd_en_i,
    input  logic         [AqW-1:0] rd_addr_i,
    output st_aq_entry_t           rd_o
);

  localparam int unsigned EntryW = $bits(st_aq_entry_t);

  // Entries are written one cycle after their request is taken. The walk
  // start of a unit-stride segment burst takes both cycles.
  typedef struct packed {
    st_aq_entry_t                 entry;
    logic                         seg_unit;
    eew_e                         eew;
    logic [3:0]                   fields;
    logic [8:0]                   run_seg;
    logic signed [RegOffsetW-1:0] reg_offset;
  } stage_t;

  st_aq_entry_t           wr_entry;
  stage_t                 stage;
  stage_t                 stage_q;
  logic                   wr_q;
  logic         [AqW-1:0] wr_addr_q;

  // ==========================================================================
  // Walk start, request cycle
  // ==========================================================================

  // A strided request starts at its first piece, whose segment lies at
  // walk_pos in its first block. An indexed piece names that byte in
  // offset. A unit-stride segment burst starts at the field element holding
  // its first byte, element k = reg_offset >> eew of the byte run, of
  // segment k / (nf + 1). The quotient is the product's upper bits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [   20:0] run_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [    4:0] start_pos;
  logic signed  [    7:0] piece_start;
  logic         [    8:0] run_elem;

  always_comb begin
    start_pos = (info_i.walk == StIndexed) ? req_i.offset :
        walk_pos(info_i.base_offset, req_i.elem_first[4:0], info_i.stride_low[4:0]);
    piece_start = $signed({3'd0, start_pos}) - $signed({1'b0, req_i.piece, 5'd0});
    run_elem = (req_i.reg_offset < 0) ? 9'd0 : 9'(req_i.reg_offset >> info_i.eew);
    run_product = 21'(run_elem) * 21'(recip_i);

    stage = '0;
    stage.entry.block = req_i.paddr[PaddrW-1:5];
    stage.entry.beats_m1 = req_i.beats_m1;
    stage.entry.vbeat = 5'((req_i.reg_offset + RegOffsetW'(info_i.base_offset)) >>> 5);
    if (info_i.walk inside {StStrided, StIndexed}) begin
      stage.entry.walk = '{
          elem: req_i.elem_first,
          field: first_field(piece_start, info_i.eew),
          start: piece_start
      };
    end
    stage.seg_unit   = info_i.walk == StSegUnit;
    stage.eew        = info_i.eew;
    stage.fields     = 4'(info_i.nf) + 4'd1;
    stage.run_seg    = 9'(run_product >> 11);
    stage.reg_offset = req_i.reg_offset;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= 1'b0;
    end else begin
      wr_q <= wr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_i) begin
      stage_q   <= stage;
      wr_addr_q <= wr_addr_i;
    end
  end

  // ==========================================================================
  // Walk start, write cycle
  // ==========================================================================

  // run_rel is the burst's first byte within its segment. It is negative
  // only for a burst that starts below the byte run, whose walk then starts
  // at field 0 of segment 0.
  logic        [12:0] run_start;
  logic signed [13:0] run_rel;

  always_comb begin
    run_start = 13'((13'(stage_q.run_seg) * 13'(stage_q.fields)) << stage_q.eew);
    run_rel   = 14'(stage_q.reg_offset) - $signed({1'b0, run_start});
    wr_entry  = stage_q.entry;
    if (stage_q.seg_unit) begin
      wr_entry.walk = '{
          elem: elem_idx_t'(stage_q.run_seg),
          field: (run_rel < 0) ? 3'd0 : 3'(run_rel >>> stage_q.eew),
          start: 8'(-run_rel)
      };
    end
  end

  // ==========================================================================
  // Queue RAM
  // ==========================================================================

  logic [EntryW-1:0] rd_raw;

  ncv_ram_1r1w #(
      .Depth(AqDepth),
      .Width(EntryW)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(rd_raw),
      .wr_en_i  (wr_q),
      .wr_addr_i(wr_addr_q),
      .wr_data_i(wr_entry)
  );

  assign rd_o = st_aq_entry_t'(rd_raw);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_run_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_q && stage_q.seg_unit |->
      stage_q.reg_offset < 512 && run_rel < $signed(
      14'(stage_q.fields) << stage_q.eew
  ) && (run_rel >= 0 || stage_q.run_seg == '0) && wr_entry.walk.start > -8'sd64 &&
      wr_entry.walk.start < 8'sd32)
  else $error("unit-stride segment burst start out of range");

  a_piece_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_q && !stage_q.seg_unit |-> 4'(wr_entry.walk.field) < stage_q.fields)
  else $error("segment piece starts past its last field");

  a_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_q && rd_en_i |-> wr_addr_q != rd_addr_i)
  else $error("address queue entry read in the cycle it is written");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

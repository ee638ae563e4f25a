// ============================================================================
// ncv_vrf_bank.sv
// One register file bank with arbitration and SECDED
// ============================================================================

module ncv_vrf_bank
  import ncv_pkg::*;
#(
    parameter int unsigned Bank = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Clear after reset
    input logic                       clear_i,
    input logic [$clog2(VrfRows)-1:0] clear_row_i,

    // Read ports, already filtered to this bank
    input  logic        [NumVrfReadPorts-1:0] rd_valid_i,
    input  vrf_rd_req_t [NumVrfReadPorts-1:0] rd_req_i,
    output logic        [NumVrfReadPorts-1:0] rd_gnt_o,
    output logic        [NumVrfReadPorts-1:0] rsp_port_o,
    output vrf_rd_rsp_t                       rsp_o,

    // Write ports, already filtered to this bank
    input  logic        [NumVrfWritePorts-1:0] wr_valid_i,
    input  vrf_wr_req_t [NumVrfWritePorts-1:0] wr_req_i,
    output logic        [NumVrfWritePorts-1:0] wr_gnt_o,
    input  flush_t                             flush_i,
    output vrf_wb_t                            wb_o,

    // Error events
    output ras_event_t ras_event_o
);

  // verilog_format: off
  localparam int unsigned RowW       = $clog2(VrfRows);
  localparam int unsigned CodeW      = ncv_secded_pkg::CodeWidth;
  localparam int unsigned LaneW      = $clog2(NumLanes);
  localparam logic        BankBeat   = Bank[0];
  localparam logic        BankParity = Bank[1];
  // verilog_format: on

  typedef logic [RowW-1:0] row_t;
  typedef logic [CodeW-1:0] code_t;

  // --------------------------------------------------------------------------
  // Write arbitration
  // --------------------------------------------------------------------------
  logic        [NumVrfWritePorts-1:0] wr_request;
  vrf_wr_req_t                        wr_sel;
  logic                               wr_accept;
  logic                               wr_keep;

  assign wr_request = clear_i ? '0 : wr_valid_i;

  ncv_vrf_arb #(
      .Ports(NumVrfWritePorts)
  ) u_wr_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (wr_request),
      .gnt_o (wr_gnt_o)
  );

  always_comb begin
    wr_sel = '0;
    for (int unsigned port = 0; port < NumVrfWritePorts; port++) begin
      if (wr_gnt_o[port]) begin
        wr_sel |= wr_req_i[port];
      end
    end
  end

  // A beat of a discarded instruction is accepted and dropped
  assign wr_accept = |wr_gnt_o;
  assign wr_keep   = wr_accept && !flush_hits(flush_i, wr_sel.rob_id);

  // --------------------------------------------------------------------------
  // Write stage
  // --------------------------------------------------------------------------
  code_t   [NumLanes-1:0] wr_code;
  logic                   wq_valid_q;
  preg_t                  wq_preg_q;
  rob_id_t                wq_rob_id_q;
  logic                   wq_last_q;
  code_t   [NumLanes-1:0] wq_code_q;
  logic    [NumLanes-1:0] wq_poison_q;
  logic                   wq_commit;
  row_t                   wq_row;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_encode
    ncv_secded_enc u_enc (
        .data_i  (wr_sel.data[lane*LaneBits+:LaneBits]),
        .poison_i(wr_sel.poison[lane]),
        .code_o  (wr_code[lane])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_valid_q  <= 1'b0;
      wq_preg_q   <= '0;
      wq_rob_id_q <= '0;
      wq_last_q   <= 1'b0;
    end else begin
      wq_valid_q <= wr_keep;
      if (wr_accept) begin
        wq_preg_q   <= wr_sel.preg;
        wq_rob_id_q <= wr_sel.rob_id;
        wq_last_q   <= wr_sel.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_accept) begin
      wq_code_q   <= wr_code;
      wq_poison_q <= wr_sel.poison;
    end
  end

  // A flush in the write cycle still drops the beat
  assign wq_commit = wq_valid_q && !flush_hits(flush_i, wq_rob_id_q);
  assign wq_row    = wq_preg_q[PregW-1:1];

  always_comb begin
    wb_o        = '0;
    wb_o.valid  = wq_commit;
    wb_o.preg   = wq_preg_q;
    wb_o.beat   = BankBeat;
    wb_o.rob_id = wq_rob_id_q;
    wb_o.last   = wq_last_q;
  end

  // --------------------------------------------------------------------------
  // Read arbitration
  // --------------------------------------------------------------------------
  logic [NumVrfReadPorts-1:0] rd_request;
  logic [NumVrfReadPorts-1:0] rd_hit;
  row_t                       rd_row;
  logic                       rd_accept;
  logic                       rd_bypass;

  assign rd_request = clear_i ? '0 : rd_valid_i;

  ncv_vrf_arb #(
      .Ports(NumVrfReadPorts)
  ) u_rd_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (rd_request),
      .gnt_o (rd_gnt_o)
  );

  always_comb begin
    rd_row = '0;
    for (int unsigned port = 0; port < NumVrfReadPorts; port++) begin
      if (rd_gnt_o[port]) begin
        rd_row |= rd_req_i[port].preg[PregW-1:1];
      end
    end
  end

  // The macro returns the old row on a same-cycle write, so the beat being
  // written is taken from the write stage instead (TL = 0 forward). Every
  // port compares its row beside the arbiter, and the grant only picks the
  // result.
  always_comb begin
    for (int unsigned port = 0; port < NumVrfReadPorts; port++) begin
      rd_hit[port] = rd_req_i[port].preg[PregW-1:1] == wq_row;
    end
  end

  // The arbiter grants whenever a port requests, so the read enable is taken
  // from the requests and skips the arbitration
  assign rd_accept = |rd_request;
  assign rd_bypass = wq_commit && ((rd_gnt_o & rd_hit) != '0);

  // --------------------------------------------------------------------------
  // Macros
  // --------------------------------------------------------------------------
  logic ram_wr_en;
  row_t ram_wr_addr;
  code_t [NumLanes-1:0] ram_wr_data;
  code_t [NumLanes-1:0] ram_rd_data;

  // Zero data has zero check bits, so the clear writes an all-zero code
  assign ram_wr_en   = clear_i || wq_commit;
  assign ram_wr_addr = clear_i ? clear_row_i : wq_row;
  assign ram_wr_data = clear_i ? '0 : wq_code_q;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    ncv_ram_1r1w #(
        .Depth(VrfRows),
        .Width(CodeW)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_accept),
        .rd_addr_i(rd_row),
        .rd_data_o(ram_rd_data[lane]),
        .wr_en_i  (ram_wr_en),
        .wr_addr_i(ram_wr_addr),
        .wr_data_i(ram_wr_data[lane])
    );
  end

  // --------------------------------------------------------------------------
  // Read stage 1: macro output and decode
  // --------------------------------------------------------------------------
  logic       [NumVrfReadPorts-1:0] s1_port_q;
  row_t                             s1_row_q;
  logic                             s1_bypass_q;
  beat_t                            s1_bypass_data_q;
  lane_mask_t                       s1_bypass_poison_q;
  logic                             s1_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_port_q   <= '0;
      s1_row_q    <= '0;
      s1_bypass_q <= 1'b0;
    end else begin
      s1_port_q   <= rd_gnt_o;
      s1_bypass_q <= rd_bypass;
      if (rd_accept) begin
        s1_row_q <= rd_row;
      end
    end
  end

  // The write stage is copied in every cycle and used only after a bypass,
  // which keeps the grant off the enables of 260 flops
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      s1_bypass_data_q[lane*LaneBits+:LaneBits] <= wq_code_q[lane][LaneBits-1:0];
    end
    s1_bypass_poison_q <= wq_poison_q;
  end

  assign s1_valid = |s1_port_q;

  beat_t      dec_data;
  lane_mask_t dec_corrected;
  lane_mask_t dec_uncorrectable;
  lane_mask_t dec_poison;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_decode
    ncv_secded_dec u_dec (
        .code_i         (ram_rd_data[lane]),
        .data_o         (dec_data[lane*LaneBits+:LaneBits]),
        .corrected_o    (dec_corrected[lane]),
        .uncorrectable_o(dec_uncorrectable[lane]),
        .poison_o       (dec_poison[lane])
    );
  end

  vrf_rd_rsp_t s1_rsp;
  lane_mask_t  s1_ce;
  lane_mask_t  s1_ue;

  always_comb begin
    if (s1_bypass_q) begin
      s1_rsp.data   = s1_bypass_data_q;
      s1_rsp.poison = s1_bypass_poison_q;
      s1_ce         = '0;
      s1_ue         = '0;
    end else begin
      s1_rsp.data   = dec_data;
      s1_rsp.poison = dec_poison | dec_uncorrectable;
      s1_ce         = s1_valid ? dec_corrected : '0;
      s1_ue         = s1_valid ? dec_uncorrectable : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Error event
  // --------------------------------------------------------------------------
  // Every lane is counted in its own class. The uncorrectable lanes are the
  // logged class, and the corrected lanes of the same beat go in the second
  // class. The location names the lowest lane of the logged class.
  logic       [LaneW-1:0] ce_lane;
  logic       [LaneW-1:0] ue_lane;
  ras_count_t             ce_count;
  ras_count_t             ue_count;
  ras_event_t             event_d;
  ras_event_t             event_q;

  always_comb begin
    ce_lane  = '0;
    ue_lane  = '0;
    ce_count = '0;
    ue_count = '0;
    for (int lane = NumLanes - 1; lane >= 0; lane--) begin
      if (s1_ce[lane]) begin
        ce_lane  = LaneW'(lane);
        ce_count = ce_count + ras_count_t'(1);
      end
      if (s1_ue[lane]) begin
        ue_lane  = LaneW'(lane);
        ue_count = ue_count + ras_count_t'(1);
      end
    end
  end

  always_comb begin
    event_d       = '0;
    event_d.valid = (|s1_ue) || (|s1_ce);
    if (|s1_ue) begin
      event_d.cls          = RasVrfUe;
      event_d.count        = ue_count;
      event_d.second_cls   = RasVrfCe;
      event_d.second_count = ce_count;
      event_d.loc          = RasLocW'({s1_row_q, BankParity, BankBeat, ue_lane});
    end else begin
      event_d.cls   = RasVrfCe;
      event_d.count = ce_count;
      event_d.loc   = RasLocW'({s1_row_q, BankParity, BankBeat, ce_lane});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= event_d;
    end
  end

  assign ras_event_o = event_q;

  // --------------------------------------------------------------------------
  // Read stage 2: response register
  // --------------------------------------------------------------------------
  logic        [NumVrfReadPorts-1:0] s2_port_q;
  vrf_rd_rsp_t                       s2_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_port_q <= '0;
    end else begin
      s2_port_q <= s1_port_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid) begin
      s2_rsp_q <= s1_rsp;
    end
  end

  assign rsp_port_o = s2_port_q;
  assign rsp_o      = s2_rsp_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  rd_gnt_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_gnt_o & ~rd_valid_i) == '0);

  wr_gnt_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_gnt_o & ~wr_valid_i) == '0);

  clear_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |-> !wq_valid_q && !rd_accept && !wr_accept);

  rd_accept_gnt_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_accept == (rd_gnt_o != '0));

  wq_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wq_valid_q |-> (wq_preg_q[0] == BankParity));

  event_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_q.valid |-> (event_q.count != '0));

  for (genvar port = 0; port < NumVrfReadPorts; port++) begin : gen_rd_port_check
    rd_port_bank_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_valid_i[port] |-> ({rd_req_i[port].preg[0], rd_req_i[port].beat} == 2'(Bank)));
  end

  for (genvar port = 0; port < NumVrfWritePorts; port++) begin : gen_wr_port_check
    wr_port_bank_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_valid_i[port] |-> ({wr_req_i[port].preg[0], wr_req_i[port].beat} == 2'(Bank)));
  end
`endif

endmodule

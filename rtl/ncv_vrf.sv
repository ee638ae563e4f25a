// ============================================================================
// ncv_vrf.sv
// Vector register file with bank arbitration and SECDED
// ============================================================================

module ncv_vrf
  import ncv_pkg::*;
#(
    parameter ncv_cfg_t Cfg = NcvCfg
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Read ports
    input  logic        [NumVrfReadPorts-1:0] rd_valid_i,
    input  vrf_rd_req_t [NumVrfReadPorts-1:0] rd_req_i,
    output logic        [NumVrfReadPorts-1:0] rd_gnt_o,
    output logic        [NumVrfReadPorts-1:0] rd_rsp_valid_o,
    output vrf_rd_rsp_t [NumVrfReadPorts-1:0] rd_rsp_o,

    // Write ports
    input  logic        [NumVrfWritePorts-1:0] wr_valid_i,
    output logic        [NumVrfWritePorts-1:0] wr_ready_o,
    input  vrf_wr_req_t [NumVrfWritePorts-1:0] wr_req_i,

    // Write-back broadcast and flush
    output vrf_wb_t [NumBanks-1:0] wb_o,
    input  flush_t                 flush_i,

    // Error events
    output ras_event_t [NumRasVrfPorts-1:0] ras_event_o
);

  localparam int unsigned RowW = $clog2(VrfRows);
  localparam int unsigned BankW = $clog2(NumBanks);

  // --------------------------------------------------------------------------
  // Clear after reset
  // --------------------------------------------------------------------------
  logic            clear_active;
  logic [RowW-1:0] clear_row_q;
  logic            init_done_q;

  assign clear_active = !init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_row_q <= '0;
      init_done_q <= 1'b0;
    end else if (clear_active) begin
      clear_row_q <= clear_row_q + RowW'(1);
      if (clear_row_q == RowW'(VrfRows - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // --------------------------------------------------------------------------
  // Bank steering
  // --------------------------------------------------------------------------
  logic [NumVrfReadPorts-1:0][BankW-1:0] rd_bank;
  logic [NumVrfWritePorts-1:0][BankW-1:0] wr_bank;
  logic [NumBanks-1:0][NumVrfReadPorts-1:0] bank_rd_valid;
  logic [NumBanks-1:0][NumVrfReadPorts-1:0] bank_rd_gnt;
  logic [NumBanks-1:0][NumVrfReadPorts-1:0] bank_rsp_port;
  vrf_rd_rsp_t [NumBanks-1:0] bank_rsp;
  logic [NumBanks-1:0][NumVrfWritePorts-1:0] bank_wr_valid;
  logic [NumBanks-1:0][NumVrfWritePorts-1:0] bank_wr_gnt;

  always_comb begin
    for (int unsigned port = 0; port < NumVrfReadPorts; port++) begin
      rd_bank[port] = {rd_req_i[port].preg[0], rd_req_i[port].beat};
    end
    for (int unsigned port = 0; port < NumVrfWritePorts; port++) begin
      wr_bank[port] = {wr_req_i[port].preg[0], wr_req_i[port].beat};
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned port = 0; port < NumVrfReadPorts; port++) begin
        bank_rd_valid[bank][port] = rd_valid_i[port] && (rd_bank[port] == BankW'(bank));
      end
      for (int unsigned port = 0; port < NumVrfWritePorts; port++) begin
        bank_wr_valid[bank][port] = wr_valid_i[port] && (wr_bank[port] == BankW'(bank));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    ncv_vrf_bank #(
        .Bank(bank)
    ) u_bank (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_active),
        .clear_row_i(clear_row_q),
        .rd_valid_i (bank_rd_valid[bank]),
        .rd_req_i   (rd_req_i),
        .rd_gnt_o   (bank_rd_gnt[bank]),
        .rsp_port_o (bank_rsp_port[bank]),
        .rsp_o      (bank_rsp[bank]),
        .wr_valid_i (bank_wr_valid[bank]),
        .wr_req_i   (wr_req_i),
        .wr_gnt_o   (bank_wr_gnt[bank]),
        .flush_i    (flush_i),
        .wb_o       (wb_o[bank]),
        .ras_event_o(ras_event_o[bank])
    );
  end

  // --------------------------------------------------------------------------
  // Port merge
  // --------------------------------------------------------------------------
  // A port holds at most one grant per cycle, so at most one bank answers it
  always_comb begin
    rd_gnt_o       = '0;
    rd_rsp_valid_o = '0;
    rd_rsp_o       = '0;
    wr_ready_o     = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      rd_gnt_o |= bank_rd_gnt[bank];
      rd_rsp_valid_o |= bank_rsp_port[bank];
      wr_ready_o |= bank_wr_gnt[bank];
      for (int unsigned port = 0; port < NumVrfReadPorts; port++) begin
        if (bank_rsp_port[bank][port]) begin
          rd_rsp_o[port] |= bank_rsp[bank];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == NcvCfg)
    else $fatal(1, "ncv_vrf supports the default configuration only");
  end

  no_access_in_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !init_done_o |-> (rd_gnt_o == '0) && (wr_ready_o == '0));

  init_done_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_o |=> init_done_o);

  rd_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##VrfReadLatency rd_rsp_valid_o == $past(
      rd_gnt_o, VrfReadLatency
  ));

  // Each port's grants and responses are unique across banks
  for (genvar port = 0; port < NumVrfReadPorts; port++) begin : gen_rd_check
    logic [NumBanks-1:0] port_gnt;
    logic [NumBanks-1:0] port_rsp;
    logic [$clog2(NumVrfReadPorts+1)-1:0] wait_q;

    for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank_bits
      assign port_gnt[bank] = bank_rd_gnt[bank][port];
      assign port_rsp[bank] = bank_rsp_port[bank][port];
    end

    // Cycles a held read request has gone without a grant
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (rd_valid_i[port] && !rd_gnt_o[port] && init_done_o) begin
        wait_q <= wait_q + 1'b1;
      end else begin
        wait_q <= '0;
      end
    end

    rd_gnt_unique_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(port_gnt));

    rd_rsp_unique_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(port_rsp));

    rd_no_starvation_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i[port] && $stable(
        rd_req_i[port]
    ) |-> 32'(wait_q) < NumVrfReadPorts);
  end

  for (genvar port = 0; port < NumVrfWritePorts; port++) begin : gen_wr_check
    logic [$clog2(NumVrfWritePorts+1)-1:0] wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (wr_valid_i[port] && !wr_ready_o[port] && init_done_o) begin
        wait_q <= wait_q + 1'b1;
      end else begin
        wait_q <= '0;
      end
    end

    // A waiting beat may be withdrawn only around a flush
    wr_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_valid_i[port] && !wr_ready_o[port] && !flush_i.valid |=>
        flush_i.valid || (wr_valid_i[port] && $stable(
        wr_req_i[port]
    )));

    wr_no_starvation_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_q) < NumVrfWritePorts);
  end
`endif

endmodule

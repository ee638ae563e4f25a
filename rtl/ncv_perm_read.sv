// ============================================================================
// ncv_perm_read.sv
// Read jobs and the two operand streams
// ============================================================================

module ncv_perm_read
  import ncv_pkg::*;
#(
    parameter int unsigned CursorW = 7
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input logic  accept_i,
    input ruop_t uop_i,

    // vrgather reads single beats of its own on the source port
    input  logic                     gather_i,
    input  logic                     gather_valid_i,
    input  preg_t     [MaxGroup-1:0] gather_preg_i,
    input  beat_idx_t                gather_beat_i,
    output logic                     gather_ready_o,

    // VRF read ports (sources, old destination)
    output logic        [1:0] rd_valid_o,
    output vrf_rd_req_t [1:0] rd_req_o,
    input  logic        [1:0] rd_gnt_i,
    input  logic        [1:0] rd_rsp_valid_i,
    input  vrf_rd_rsp_t [1:0] rd_rsp_i,

    // Operand beats in job order
    output logic        [1:0] data_valid_o,
    input  logic        [1:0] data_ready_i,
    output vrf_rd_rsp_t [1:0] data_o,

    // Decode of the accepted micro-op
    output beat_idx_t                 group_last_o,
    output vl_t                       vlmax_o,
    output vl_t                       offset_o,
    output logic signed [CursorW-1:0] cursor_o,
    output logic        [        4:0] shift_o,
    output logic                      reduction_o,
    output logic                      to_scalar_o,
    output logic                      to_vector_o,
    output logic                      mask_bits_o,
    output logic                      iota_o,
    output logic                      gather_o,
    output logic                      loads_mask_o
);

  localparam int unsigned PortSrc = 0;
  localparam int unsigned PortOld = 1;

  logic      [         1:0] job_ready;

  // Heads of the job queues filled at accept
  logic                     src_head_valid;
  preg_t     [MaxGroup-1:0] src_head_preg;
  beat_idx_t                src_head_first;
  beat_idx_t                src_head_last;
  logic                     old_head_valid;
  preg_t     [MaxGroup-1:0] old_head_preg;
  beat_idx_t                old_head_first;
  beat_idx_t                old_head_last;

  // Source port job, the head or a vrgather beat
  logic                     src_job_valid;
  preg_t     [MaxGroup-1:0] src_job_preg;
  beat_idx_t                src_job_first;
  beat_idx_t                src_job_last;

  always_comb begin
    if (gather_i) begin
      src_job_valid = gather_valid_i;
      src_job_preg  = gather_preg_i;
      src_job_first = gather_beat_i;
      src_job_last  = gather_beat_i;
    end else begin
      src_job_valid = src_head_valid;
      src_job_preg  = src_head_preg;
      src_job_first = src_head_first;
      src_job_last  = src_head_last;
    end
  end

  ncv_perm_rdstream u_src_stream (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort_i),
      .job_valid_i   (src_job_valid),
      .job_ready_o   (job_ready[PortSrc]),
      .job_preg_i    (src_job_preg),
      .job_first_i   (src_job_first),
      .job_last_i    (src_job_last),
      .rd_valid_o    (rd_valid_o[PortSrc]),
      .rd_req_o      (rd_req_o[PortSrc]),
      .rd_gnt_i      (rd_gnt_i[PortSrc]),
      .rd_rsp_valid_i(rd_rsp_valid_i[PortSrc]),
      .rd_rsp_i      (rd_rsp_i[PortSrc]),
      .data_valid_o  (data_valid_o[PortSrc]),
      .data_ready_i  (data_ready_i[PortSrc]),
      .data_o        (data_o[PortSrc])
  );

  ncv_perm_rdstream u_old_stream (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort_i),
      .job_valid_i   (old_head_valid),
      .job_ready_o   (job_ready[PortOld]),
      .job_preg_i    (old_head_preg),
      .job_first_i   (old_head_first),
      .job_last_i    (old_head_last),
      .rd_valid_o    (rd_valid_o[PortOld]),
      .rd_req_o      (rd_req_o[PortOld]),
      .rd_gnt_i      (rd_gnt_i[PortOld]),
      .rd_rsp_valid_i(rd_rsp_valid_i[PortOld]),
      .rd_rsp_i      (rd_rsp_i[PortOld]),
      .data_valid_o  (data_valid_o[PortOld]),
      .data_ready_i  (data_ready_i[PortOld]),
      .data_o        (data_o[PortOld])
  );

  ncv_perm_jobs #(
      .CursorW(CursorW)
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .abort_i     (abort_i),
      .accept_i    (accept_i),
      .uop_i       (uop_i),
      .job_ready_i (job_ready),
      .src_valid_o (src_head_valid),
      .src_preg_o  (src_head_preg),
      .src_first_o (src_head_first),
      .src_last_o  (src_head_last),
      .old_valid_o (old_head_valid),
      .old_preg_o  (old_head_preg),
      .old_first_o (old_head_first),
      .old_last_o  (old_head_last),
      .group_last_o(group_last_o),
      .vlmax_o     (vlmax_o),
      .offset_o    (offset_o),
      .cursor_o    (cursor_o),
      .shift_o     (shift_o),
      .reduction_o (reduction_o),
      .to_scalar_o (to_scalar_o),
      .to_vector_o (to_vector_o),
      .mask_bits_o (mask_bits_o),
      .iota_o      (iota_o),
      .gather_o    (gather_o),
      .loads_mask_o(loads_mask_o)
  );

  assign gather_ready_o = job_ready[PortSrc];

endmodule

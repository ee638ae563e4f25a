// ============================================================================
// ncv_perm_jobs.sv
// Instruction decode and ordered read jobs at accept
// ============================================================================

module ncv_perm_jobs
  import ncv_pkg::*;
#(
    parameter int unsigned CursorW = 7
) (
    input logic  clk_i,
    input logic  rst_ni,
    input logic  abort_i,
    input logic  accept_i,
    // Only the fields that shape the read jobs are used
    /* verilator lint_off UNUSEDSIGNAL */
    input ruop_t uop_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Queue heads toward the source and old-destination streams
    input  logic      [         1:0] job_ready_i,
    output logic                     src_valid_o,
    output preg_t     [MaxGroup-1:0] src_preg_o,
    output beat_idx_t                src_first_o,
    output beat_idx_t                src_last_o,
    output logic                     old_valid_o,
    output preg_t     [MaxGroup-1:0] old_preg_o,
    output beat_idx_t                old_first_o,
    output beat_idx_t                old_last_o,

    // Decode of uop_i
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

  typedef struct packed {
    logic                 valid;
    preg_t [MaxGroup-1:0] preg;
    beat_idx_t            first;
    beat_idx_t            last;
  } read_job_t;

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  logic      [3:0] group_regs;
  beat_idx_t       group_last;
  vl_t             uop_vlmax;
  vl_t             uop_offset;
  logic            uop_up;
  logic            uop_reduction;
  logic            uop_to_scalar;
  logic            uop_to_vector;
  logic            uop_mask_bits;
  logic            uop_mask_logic;
  logic            uop_iota;
  logic            uop_loads_mask;
  logic            uop_gather;
  logic            uop_compress;
  beat_idx_t       index_first;
  beat_idx_t       index_last;
  beat_idx_t       body_last;
  beat_idx_t       iota_src_last;

  always_comb begin
    automatic perm_op_e       op = perm_op_e'(uop_i.uop.op);
    automatic logic     [3:0] log2_vlmax;

    group_regs = emul_nregs(uop_i.uop.lmul);
    uop_reduction = op inside {PermRedsum, PermRedand, PermRedor, PermRedxor, PermRedminu,
                               PermRedmin, PermRedmaxu, PermRedmax, PermWredsumu,
                               PermWredsum, PermFredusum, PermFredosum, PermFredmin,
                               PermFredmax, PermFwredusum, PermFwredosum};
    uop_to_scalar = op inside {PermMvXS, PermFmvFS};
    uop_to_vector = op inside {PermMvSX, PermFmvSF};
    uop_up = op inside {PermSlideup, PermSlide1up, PermFslide1up};
    uop_mask_logic = op inside {PermMand, PermMnand, PermMandn, PermMxor, PermMor, PermMnor,
                                PermMorn, PermMxnor};
    uop_mask_bits = uop_mask_logic || (op inside {PermCpop, PermFirst, PermMsbf, PermMsif,
                                                  PermMsof});
    uop_iota = op inside {PermIota, PermId};
    uop_gather = op inside {PermRgather, PermRgatherei16};
    uop_compress = (op == PermCompress);
    uop_loads_mask = uop_i.uop.masked || uop_mask_logic || uop_compress;

    // VLMAX = VLEN * LMUL / SEW, a power of two
    log2_vlmax = 4'($clog2(Vlen / 8)) - 4'(uop_i.uop.sew);
    if (uop_i.uop.lmul[2]) begin
      log2_vlmax = log2_vlmax - (4'd4 - 4'({1'b0, uop_i.uop.lmul[1:0]}));
    end else begin
      log2_vlmax = log2_vlmax + 4'(uop_i.uop.lmul[1:0]);
    end
    uop_vlmax = vl_t'(1) << log2_vlmax;

    if (op inside {PermSlide1up, PermSlide1down, PermFslide1up, PermFslide1down}) begin
      uop_offset = vl_t'(1);
    end else if (uop_i.uop.scalar >= xlen_t'(uop_vlmax)) begin
      uop_offset = uop_vlmax;
    end else begin
      uop_offset = vl_t'(uop_i.uop.scalar);
    end

    group_last = beat_idx_t'(2 * group_regs - 1);
    if (uop_to_scalar || uop_to_vector || uop_mask_bits) begin
      group_last = beat_idx_t'(BeatsPerReg - 1);
    end

    // Index beats of vrgather from vstart to vl - 1, source beats of vcompress
    begin
      automatic eew_e index_eew = (op == PermRgatherei16) ? Ew16 : uop_i.uop.sew;
      index_first = beat_idx_t'((32'(uop_i.uop.vstart) << index_eew) >> 5);
      index_last  = beat_idx_t'((32'(uop_i.uop.vl - vl_t'(1)) << index_eew) >> 5);
      body_last   = beat_idx_t'((32'(uop_i.uop.vl - vl_t'(1)) << uop_i.uop.sew) >> 5);
    end

    // viota.m reads the mask beats that hold the group's elements
    iota_src_last = beat_idx_t'((((32'(group_last) + 1) << (5 - 32'(uop_i.uop.sew))) - 1) >> 8);
  end

  // Source window of the first destination beat, in bytes
  logic signed [CursorW+5:0] first_byte;
  logic signed [CursorW-1:0] first_cursor;
  logic        [        4:0] first_shift;
  logic        [CursorW+5:0] offset_bytes;

  always_comb begin
    offset_bytes = (CursorW + 6)'(uop_offset) << uop_i.uop.sew;
    first_byte   = uop_up ? -$signed(offset_bytes) : $signed(offset_bytes);
    first_cursor = CursorW'(first_byte >>> 5);
    first_shift  = first_byte[4:0];
  end

  assign group_last_o = group_last;
  assign vlmax_o      = uop_vlmax;
  assign offset_o     = uop_offset;
  assign cursor_o     = first_cursor;
  assign shift_o      = first_shift;
  assign reduction_o  = uop_reduction;
  assign to_scalar_o  = uop_to_scalar;
  assign to_vector_o  = uop_to_vector;
  assign mask_bits_o  = uop_mask_bits;
  assign iota_o       = uop_iota;
  assign gather_o     = uop_gather || uop_compress;
  assign loads_mask_o = uop_loads_mask;

  // --------------------------------------------------------------------------
  // Job queues
  // --------------------------------------------------------------------------

  read_job_t [1:0] src_jobs_q;
  read_job_t [1:0] old_jobs_q;

  function automatic read_job_t make_job(preg_t [MaxGroup-1:0] preg, beat_idx_t first,
                                         beat_idx_t last);
    read_job_t job;
    job.valid = 1'b1;
    job.preg  = preg;
    job.first = first;
    job.last  = last;
    return job;
  endfunction

  function automatic preg_t [MaxGroup-1:0] one_reg(preg_t preg);
    return {MaxGroup{preg}};
  endfunction

  read_job_t [1:0] src_jobs_d;
  read_job_t [1:0] old_jobs_d;

  always_comb begin
    automatic read_job_t main_job = '0;
    automatic logic signed [CursorW-1:0] lo_beat;
    automatic logic signed [CursorW-1:0] hi_beat;
    automatic logic signed [CursorW-1:0] last_in;

    src_jobs_d = src_jobs_q;
    old_jobs_d = old_jobs_q;

    if (job_ready_i[PortSrc] && src_jobs_q[0].valid) begin
      src_jobs_d[0] = src_jobs_q[1];
      src_jobs_d[1] = '0;
    end
    if (job_ready_i[PortOld] && old_jobs_q[0].valid) begin
      old_jobs_d[0] = old_jobs_q[1];
      old_jobs_d[1] = '0;
    end

    if (accept_i) begin
      src_jobs_d = '0;
      old_jobs_d = '0;

      // Source beats that the window reaches inside the group
      last_in = CursorW'(group_last);
      lo_beat = (first_cursor < 0) ? '0 : first_cursor;
      hi_beat = first_cursor + CursorW'(group_last) + CursorW'(1);
      if (hi_beat > last_in) begin
        hi_beat = last_in;
      end

      if (uop_reduction || uop_to_scalar) begin
        main_job = make_job(uop_i.vs2_preg, '0, uop_to_scalar ? '0 : group_last);
      end else if (uop_mask_bits) begin
        main_job = make_job(one_reg(uop_i.vs2_preg[0]), '0, beat_idx_t'(BeatsPerReg - 1));
      end else if (uop_compress) begin
        main_job = make_job(uop_i.vs2_preg, '0, body_last);
      end else if (uop_gather) begin
        main_job.valid = 1'b0;
      end else if (uop_iota) begin
        main_job.valid = 1'b0;
        if (perm_op_e'(uop_i.uop.op) == PermIota) begin
          main_job = make_job(one_reg(uop_i.vs2_preg[0]), '0, iota_src_last);
        end
      end else if (!uop_to_vector && (lo_beat <= hi_beat)) begin
        main_job = make_job(uop_i.vs2_preg, beat_idx_t'(lo_beat), beat_idx_t'(hi_beat));
      end

      if (uop_loads_mask) begin
        src_jobs_d[0] = make_job(
          one_reg(
            (uop_mask_logic || uop_compress) ? uop_i.vs1_preg[0] : uop_i.v0_preg
          ),
          '0,
          beat_idx_t'(BeatsPerReg - 1)
        );
        src_jobs_d[1] = main_job;
      end else begin
        src_jobs_d[0] = main_job;
      end

      if (uop_reduction) begin
        old_jobs_d[0] = make_job(one_reg(uop_i.vs1_preg[0]), '0, '0);
        if (uop_i.uop.vd_read) begin
          old_jobs_d[1] = make_job(uop_i.vd_old_preg, '0, beat_idx_t'(BeatsPerReg - 1));
        end
      end else if (uop_gather) begin
        if (!uop_i.uop.use_scalar) begin
          old_jobs_d[0] = make_job(uop_i.vs1_preg, index_first, index_last);
        end
      end else if (!uop_to_scalar && uop_i.uop.vd_read) begin
        old_jobs_d[0] = make_job(uop_i.vd_old_preg, '0, group_last);
      end
    end

    if (abort_i) begin
      src_jobs_d = '0;
      old_jobs_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_jobs_q <= '0;
      old_jobs_q <= '0;
    end else begin
      src_jobs_q <= src_jobs_d;
      old_jobs_q <= old_jobs_d;
    end
  end

  assign src_valid_o = src_jobs_q[0].valid;
  assign src_preg_o  = src_jobs_q[0].preg;
  assign src_first_o = src_jobs_q[0].first;
  assign src_last_o  = src_jobs_q[0].last;
  assign old_valid_o = old_jobs_q[0].valid;
  assign old_preg_o  = old_jobs_q[0].preg;
  assign old_first_o = old_jobs_q[0].first;
  assign old_last_o  = old_jobs_q[0].last;

endmodule

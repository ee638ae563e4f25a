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
  logic            uop_slide_one;
  logic            scalar_clamp;
  logic            uop_reduction;
  logic            uop_to_scalar;
  logic            uop_to_vector;
  logic            uop_mask_bits;
  logic            uop_mask_logic;
  logic            uop_iota;
  logic            uop_loads_mask;
  logic            uop_gather;
  logic            uop_compress;
  logic            uop_slide;
  beat_idx_t       index_first;
  beat_idx_t       index_last;
  beat_idx_t       body_last;
  beat_idx_t       iota_src_last;

  always_comb begin
    automatic perm_op_e           op = perm_op_e'(uop_i.uop.op);
    automatic logic     [    3:0] log2_vlmax;
    automatic logic     [    3:0] log2_group_bytes;
    automatic logic     [VlW-1:0] vlmax_bits;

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
    uop_slide = !(uop_reduction || uop_to_scalar || uop_to_vector || uop_mask_bits || uop_iota ||
                  uop_gather || uop_compress);

    // VLMAX = VLEN * LMUL / SEW, a power of two
    log2_vlmax = 4'($clog2(Vlen / 8)) - 4'(uop_i.uop.sew);
    if (uop_i.uop.lmul[2]) begin
      log2_vlmax = log2_vlmax - (4'd4 - 4'({1'b0, uop_i.uop.lmul[1:0]}));
    end else begin
      log2_vlmax = log2_vlmax + 4'(uop_i.uop.lmul[1:0]);
    end
    uop_vlmax = vl_t'(1) << log2_vlmax;

    // Scalar at or above VLMAX, an OR over its bits from log2(VLMAX) up. Bit i
    // counts when i + SEW reaches log2(VLEN * LMUL / 8), which avoids a
    // subtraction. The vlmul code is log2(LMUL) in two's complement.
    log2_group_bytes = 4'($clog2(Vlen / 8)) + {uop_i.uop.lmul[2], uop_i.uop.lmul};
    vlmax_bits = VlW'(({(VlW + 3) {1'b1}} << log2_group_bytes) >> uop_i.uop.sew);
    scalar_clamp = (|uop_i.uop.scalar[Xlen-1:VlW]) || (|(uop_i.uop.scalar[VlW-1:0] & vlmax_bits));

    uop_slide_one = op inside {PermSlide1up, PermSlide1down, PermFslide1up, PermFslide1down};
    if (uop_slide_one) begin
      uop_offset = vl_t'(1);
    end else if (scalar_clamp) begin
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

  // --------------------------------------------------------------------------
  // Source window
  // --------------------------------------------------------------------------

  localparam int unsigned ByteW = CursorW + 6;

  typedef struct packed {
    logic signed [CursorW-1:0] cursor;
    logic [4:0]                shift;
    logic                      valid;
    beat_idx_t                 first;
    beat_idx_t                 last;
  } window_t;

  // Beats of the group that a window of the given offset reaches. A slide-down
  // reads from the offset beat to the group end, a slide-up from beat 0 to the
  // group end less the offset rounded up to a beat. Because the group is a power
  // of two beats, the clamps against its end reduce to mask tests.
  function automatic window_t slide_window(logic [ByteW-1:0] offset_bytes, logic up,
                                           logic [ByteW-1:0] group_mask);
    window_t             window;
    logic    [ByteW-2:0] offset_neg;
    logic                offset_fits;

    // Negation without a carry chain
    for (int unsigned bit_index = 0; bit_index < ByteW - 1; bit_index++) begin
      offset_neg[bit_index] = offset_bytes[bit_index] ^
                              (|(offset_bytes & ByteW'((1 << bit_index) - 1)));
    end

    offset_fits = ~|(offset_bytes & ~group_mask);
    if (up) begin
      window.cursor = offset_neg[ByteW-2:5];
      window.shift  = offset_neg[4:0];
      window.valid  = offset_fits || (offset_bytes == group_mask + ByteW'(1));
      window.first  = '0;
      if (offset_bytes == '0) begin
        window.last = group_mask[5+:BeatIdxW];
      end else begin
        window.last = offset_neg[5+:BeatIdxW] & group_mask[5+:BeatIdxW];
      end
    end else begin
      window.cursor = offset_bytes[ByteW-2:5];
      window.shift  = offset_bytes[4:0];
      window.valid  = offset_fits;
      window.first  = offset_bytes[5+:BeatIdxW];
      window.last   = group_mask[5+:BeatIdxW];
    end
    return window;
  endfunction

  window_t window;

  // Each offset candidate gets a window of its own, and the clamp compare
  // selects among the finished windows to keep it off the window arithmetic.
  always_comb begin
    automatic logic [ByteW-1:0] group_mask = {(ByteW - 5)'(2 * group_regs - 1), 5'h1f};
    automatic window_t one_window;
    automatic window_t vlmax_window;
    automatic window_t scalar_window;

    one_window = slide_window(ByteW'(1) << uop_i.uop.sew, uop_up, group_mask);
    vlmax_window = slide_window(ByteW'(uop_vlmax) << uop_i.uop.sew, uop_up, group_mask);
    scalar_window =
        slide_window(ByteW'(uop_i.uop.scalar[VlW-1:0]) << uop_i.uop.sew, uop_up, group_mask);

    if (uop_slide_one) begin
      window = one_window;
    end else if (scalar_clamp) begin
      window = vlmax_window;
    end else begin
      window = scalar_window;
    end
  end

  assign group_last_o = group_last;
  assign vlmax_o      = uop_vlmax;
  assign offset_o     = uop_offset;
  assign cursor_o     = window.cursor;
  assign shift_o      = window.shift;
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

      // The slide window is decided last, so its case comes first in the chain
      if (uop_slide) begin
        if (window.valid) begin
          main_job = make_job(uop_i.vs2_preg, window.first, window.last);
        end
      end else if (uop_reduction || uop_to_scalar) begin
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

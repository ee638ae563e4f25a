// ============================================================================
// ncv_perm_red.sv
// Integer and FP reduction sequencing
// ============================================================================

module ncv_perm_red
  import ncv_pkg::*;
  import ncv_perm_pkg::*;
#(
    parameter int unsigned Lanes     = NumLanes,
    // Derived
    parameter int unsigned ChunkBits = Lanes * LaneBits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    // Instruction, held by the caller from start to done
    input logic                         start_i,
    input perm_op_e                     op_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input perm_instr_t                  instr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [      Vlen-1:0] mask_i,
    input logic        [2*NumLanes-1:0] mask_poison_i,
    input beat_idx_t                    last_beat_i,

    // vs1 beat 0, then the vs2 group
    input  logic        init_valid_i,
    output logic        init_ready_o,
    input  vrf_rd_rsp_t init_i,
    input  logic        src_valid_i,
    output logic        src_ready_o,
    input  vrf_rd_rsp_t src_i,

    // Result in the low element, held until the next start
    output logic                    idle_o,
    output logic                    done_o,
    output eew_e                    acc_eew_o,
    output logic    [ChunkBits-1:0] acc_o,
    output logic                    poison_o,
    output fflags_t                 flags_o
);

  localparam int unsigned Passes = NumLanes / Lanes;
  localparam int unsigned PassW = Passes > 1 ? $clog2(Passes) : 1;
  localparam int unsigned ChunkBytesLog = $clog2(ChunkBits / 8);

  typedef enum logic [2:0] {
    RedIdle,
    RedInit,
    RedAccumulate,
    RedFold,
    RedFinal,
    RedFp,
    RedDone
  } red_state_e;

  red_state_e                 state_q;
  logic       [ChunkBits-1:0] acc_q;
  logic       [ChunkBits-1:0] init_q;
  beat_idx_t                  beat_q;
  logic                       half_q;
  logic       [    PassW-1:0] pass_q;
  logic       [          2:0] fold_q;
  logic                       poison_q;
  fflags_t                    flags_q;

  logic                       fp;
  logic                       widening;

  assign fp       = op_i inside {PermFredusum, PermFredosum, PermFredmin, PermFredmax,
                                 PermFwredusum, PermFwredosum};
  assign widening = op_i inside {PermWredsumu, PermWredsum};

  // --------------------------------------------------------------------------
  // Integer datapath
  // --------------------------------------------------------------------------

  eew_e                   acc_eew;
  logic [ChunkBits/8-1:0] element_poison;
  logic [  ChunkBits-1:0] identity;
  logic [  ChunkBits-1:0] alu_result;

  ncv_perm_reduce #(
      .Lanes(Lanes)
  ) u_reduce (
      .op_i         (op_i),
      .sew_i        (instr_i.sew),
      .beat_i       (beat_q),
      .half_i       (half_q),
      .pass_i       (pass_q),
      .vl_i         (instr_i.vl),
      .masked_i     (instr_i.masked),
      .mask_i       (mask_i),
      .mask_poison_i(mask_poison_i),
      .src_i        (src_i),
      .acc_i        (acc_q),
      .init_i       (init_q),
      .fold_i       (fold_q),
      .fold_step_i  (state_q == RedFold),
      .final_step_i (state_q == RedFinal),
      .acc_eew_o    (acc_eew),
      .identity_o   (identity),
      .poison_o     (element_poison),
      .result_o     (alu_result)
  );

  // --------------------------------------------------------------------------
  // FP datapath
  // --------------------------------------------------------------------------

  logic           fred_idle;
  logic           fred_src_ready;
  logic           fred_done;
  logic    [63:0] fred_result;
  fflags_t        fred_flags;
  logic           fred_poison;

  ncv_perm_fred #(
      .Lanes(Lanes)
  ) u_fred (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .abort_i      (abort_i),
      .start_i      ((state_q == RedFp) && fred_idle),
      .op_i         (op_i),
      .sew_i        (instr_i.sew),
      .frm_i        (instr_i.frm),
      .vl_i         (instr_i.vl),
      .masked_i     (instr_i.masked),
      .mask_i       (mask_i),
      .mask_poison_i(mask_poison_i),
      .last_beat_i  (last_beat_i),
      .init_i       (init_q[63:0]),
      .src_valid_i  (src_valid_i),
      .src_ready_o  (fred_src_ready),
      .src_i        (src_i),
      .idle_o       (fred_idle),
      .done_o       (fred_done),
      .result_o     (fred_result),
      .flags_o      (fred_flags),
      .poison_o     (fred_poison)
  );

  // --------------------------------------------------------------------------
  // Sequencing
  // --------------------------------------------------------------------------

  logic accumulate_step;
  logic last_pass;
  logic fold_needed;
  logic fold_last;

  assign accumulate_step = (state_q == RedAccumulate) && src_valid_i;
  assign init_ready_o = (state_q == RedInit);
  assign last_pass = Passes == 1 || pass_q == PassW'(Passes - 1);

  // Halving steps down to one accumulator element, none when the
  // accumulator already holds a single element
  assign fold_needed = (32'(acc_eew) < ChunkBytesLog);
  assign fold_last = (32'(fold_q) == ChunkBytesLog - 1 - 32'(acc_eew));

  always_comb begin
    unique case (state_q)
      RedAccumulate: src_ready_o = accumulate_step && last_pass && (!widening || half_q);
      RedFp:         src_ready_o = fred_src_ready;
      default:       src_ready_o = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= RedIdle;
      acc_q    <= '0;
      init_q   <= '0;
      beat_q   <= '0;
      half_q   <= 1'b0;
      fold_q   <= '0;
      poison_q <= 1'b0;
      flags_q  <= '0;
    end else if (abort_i) begin
      state_q <= RedIdle;
    end else begin
      unique case (state_q)
        RedIdle: begin
          if (start_i) begin
            beat_q   <= '0;
            half_q   <= 1'b0;
            fold_q   <= '0;
            poison_q <= 1'b0;
            flags_q  <= '0;
            state_q  <= RedInit;
          end
        end

        RedInit: begin
          if (init_valid_i) begin
            init_q   <= init_i.data[ChunkBits-1:0];
            poison_q <= init_i.poison[0];
            acc_q    <= identity;
            state_q  <= fp ? RedFp : RedAccumulate;
          end
        end

        RedAccumulate: begin
          if (accumulate_step) begin
            acc_q    <= alu_result;
            poison_q <= poison_q || (|element_poison);
            if (last_pass) begin
              half_q <= widening && !half_q;
              if (!widening || half_q) begin
                beat_q <= beat_q + 1'b1;
                if (beat_q == last_beat_i) begin
                  fold_q  <= '0;
                  state_q <= fold_needed ? RedFold : RedFinal;
                end
              end
            end
          end
        end

        RedFold: begin
          acc_q  <= alu_result;
          fold_q <= fold_q + 3'd1;
          if (fold_last) begin
            state_q <= RedFinal;
          end
        end

        RedFinal: begin
          acc_q   <= alu_result;
          state_q <= RedDone;
        end

        RedFp: begin
          if (fred_done) begin
            acc_q    <= ChunkBits'(fred_result);
            poison_q <= poison_q || fred_poison;
            flags_q  <= fred_flags;
            state_q  <= RedDone;
          end
        end

        RedDone: state_q <= RedIdle;

        default: state_q <= RedIdle;
      endcase
    end
  end

  // Pass of the source beat being accumulated
  if (Passes == 1) begin : g_whole
    assign pass_q = '0;
  end else begin : g_passes
    logic [PassW-1:0] count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else if (abort_i || (state_q == RedIdle)) begin
        count_q <= '0;
      end else if (accumulate_step) begin
        count_q <= last_pass ? '0 : count_q + 1'b1;
      end
    end

    assign pass_q = count_q;
  end

  assign idle_o    = (state_q == RedIdle);
  assign done_o    = (state_q == RedDone);
  assign acc_eew_o = acc_eew;
  assign acc_o     = acc_q;
  assign poison_o  = poison_q;
  assign flags_o   = flags_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == RedIdle);

  fp_flags_only_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o && !fp |-> flags_q == '0);
`endif

endmodule

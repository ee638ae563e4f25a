// ============================================================================
// ncv_perm.sv
// Cross-lane permutation, mask and reduction unit
// ============================================================================

module ncv_perm
  import ncv_pkg::*;
  import ncv_perm_pkg::*;
#(
    parameter ncv_cfg_t Cfg = NcvCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Instruction from the permute queue
    input  logic  uop_valid_i,
    output logic  uop_ready_o,
    input  ruop_t uop_i,

    // VRF read ports (sources, old destination)
    output logic        [1:0] rd_valid_o,
    output vrf_rd_req_t [1:0] rd_req_o,
    input  logic        [1:0] rd_gnt_i,
    input  logic        [1:0] rd_rsp_valid_i,
    input  vrf_rd_rsp_t [1:0] rd_rsp_i,

    // VRF write port
    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output vrf_wr_req_t wr_o,

    // Status to the ROB
    output logic    status_valid_o,
    output status_t status_o,

    input flush_t flush_i
);

  localparam int unsigned PortSrc = 0;
  localparam int unsigned PortOld = 1;
  localparam int unsigned WrDepth = 2;
  localparam int unsigned CursorW = 7;

  // A unit of fewer lanes builds each destination beat in passes of Lanes
  // lane words, lowest lanes first
  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Passes = NumLanes / Lanes;
  localparam int unsigned PassW = Passes > 1 ? $clog2(Passes) : 1;
  localparam int unsigned ChunkBits = Lanes * LaneBits;
  localparam int unsigned ChunkBytes = ChunkBits / 8;
  localparam int unsigned MaskIndexW = $clog2(ChunkBits);

  typedef enum logic [4:0] {
    StIdle,
    StMask,
    StSlidePrime,
    StSlide,
    StMoveToScalar,
    StMoveToVector,
    StReduce,
    StRedWrite,
    StMaskBits,
    StIota,
    StGather,
    StDone
  } state_e;

  // --------------------------------------------------------------------------
  // Configuration check
  // --------------------------------------------------------------------------

  if (Lanes == 0 || Lanes > NumLanes || NumLanes % Lanes != 0) begin : g_cfg_check
    $error("ncv_perm: Cfg.lanes must divide the beat into whole passes");
  end

  // --------------------------------------------------------------------------
  // Sequencer state
  // --------------------------------------------------------------------------

  state_e                       state_q;
  state_e                       after_mask_q;
  perm_op_e                     op_q;
  perm_instr_t                  instr_q;
  logic        [      Vlen-1:0] mask_q;
  logic        [2*NumLanes-1:0] mask_poison_q;
  logic                         mask_last;
  beat_idx_t                    beat_q;
  beat_idx_t                    last_beat_q;
  logic        [     PassW-1:0] pass_q;
  logic                         last_pass;
  logic                         poison_q;
  fflags_t                      fflags_q;

  // Mask instructions
  logic                         found_q;
  vl_t                          count_q;
  logic        [     ElemW-1:0] first_q;
  logic                         unit_poison_q;

  // Decode of the op
  logic                         is_mask_bits;
  logic                         is_mask_dest;

  always_comb begin
    is_mask_bits = op_q inside {PermMand, PermMnand, PermMandn, PermMxor, PermMor, PermMnor,
                                PermMorn, PermMxnor, PermCpop, PermFirst, PermMsbf, PermMsif,
                                PermMsof};
    is_mask_dest = is_mask_bits && !(op_q inside {PermCpop, PermFirst});
  end

  // --------------------------------------------------------------------------
  // Read streams
  // --------------------------------------------------------------------------

  logic              abort;
  logic              gather_job_ready;
  logic        [1:0] data_valid;
  logic        [1:0] data_ready;
  vrf_rd_rsp_t [1:0] data;

  assign abort = (state_q != StIdle) && flush_hits(flush_i, instr_q.rob_id);

  // vrgather issues its own single-beat reads on the source port
  logic                     gather_active;
  logic                     gather_job_valid;
  preg_t     [MaxGroup-1:0] gather_job_preg;
  beat_idx_t                gather_job_beat;

  assign gather_active = (state_q == StGather);



  // --------------------------------------------------------------------------
  // Write queue
  // --------------------------------------------------------------------------

  logic                                wr_push;
  logic                                wr_space;
  vrf_wr_req_t                         wr_entry;
  logic        [$clog2(WrDepth+1)-1:0] wr_count;

  ncv_fifo #(
      .Depth(WrDepth),
      .T    (vrf_wr_req_t)
  ) u_write_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (abort),
      .push_valid_i(wr_push),
      .push_ready_o(wr_space),
      .push_data_i (wr_entry),
      .pop_valid_o (wr_valid_o),
      .pop_ready_i (wr_ready_i),
      .pop_data_o  (wr_o),
      .count_o     (wr_count)
  );

  // --------------------------------------------------------------------------
  // Accept
  // --------------------------------------------------------------------------

  logic                      accept;
  beat_idx_t                 group_last;
  vl_t                       uop_vlmax;
  vl_t                       uop_offset;
  logic signed [CursorW-1:0] first_cursor;
  logic        [        4:0] first_shift;
  logic                      uop_reduction;
  logic                      uop_to_scalar;
  logic                      uop_to_vector;
  logic                      uop_mask_bits;
  logic                      uop_iota;
  logic                      uop_gather;
  logic                      uop_loads_mask;

  assign uop_ready_o = (state_q == StIdle);
  assign accept      = uop_valid_i && uop_ready_o && !flush_hits(flush_i, uop_i.rob_id);

  ncv_perm_read #(
      .CursorW(CursorW)
  ) u_read (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort),
      .accept_i      (accept),
      .uop_i         (uop_i),
      .gather_i      (gather_active && (op_q != PermCompress)),
      .gather_valid_i(gather_job_valid),
      .gather_preg_i (gather_job_preg),
      .gather_beat_i (gather_job_beat),
      .gather_ready_o(gather_job_ready),
      .rd_valid_o    (rd_valid_o),
      .rd_req_o      (rd_req_o),
      .rd_gnt_i      (rd_gnt_i),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .data_valid_o  (data_valid),
      .data_ready_i  (data_ready),
      .data_o        (data),
      .group_last_o  (group_last),
      .vlmax_o       (uop_vlmax),
      .offset_o      (uop_offset),
      .cursor_o      (first_cursor),
      .shift_o       (first_shift),
      .reduction_o   (uop_reduction),
      .to_scalar_o   (uop_to_scalar),
      .to_vector_o   (uop_to_vector),
      .mask_bits_o   (uop_mask_bits),
      .iota_o        (uop_iota),
      .gather_o      (uop_gather),
      .loads_mask_o  (uop_loads_mask)
  );

  // --------------------------------------------------------------------------
  // Instruction and mask registers
  // --------------------------------------------------------------------------

  ncv_perm_instr u_instr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .accept_i     (accept),
      .uop_i        (uop_i),
      .vlmax_i      (uop_vlmax),
      .offset_i     (uop_offset),
      .mask_load_i  ((state_q == StMask) && data_valid[PortSrc]),
      .mask_i       (data[PortSrc]),
      .op_o         (op_q),
      .instr_o      (instr_q),
      .mask_o       (mask_q),
      .mask_poison_o(mask_poison_q),
      .mask_last_o  (mask_last)
  );

  // --------------------------------------------------------------------------
  // Slide funnel
  // --------------------------------------------------------------------------

  logic                  slide_step;
  logic                  cursor_hi_in;
  logic                  prime_read;
  logic [ ChunkBits-1:0] funnel_data;
  logic [ChunkBytes-1:0] funnel_poison;

  ncv_perm_slide #(
      .CursorW(CursorW),
      .Lanes  (Lanes)
  ) u_slide (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (accept),
      .cursor_i    (first_cursor),
      .shift_i     (first_shift),
      .prime_i     (state_q == StSlidePrime),
      .step_i      (slide_step && last_pass),
      .last_beat_i (last_beat_q),
      .pass_i      (pass_q),
      .src_valid_i (data_valid[PortSrc]),
      .src_i       (data[PortSrc]),
      .prime_read_o(prime_read),
      .high_in_o   (cursor_hi_in),
      .data_o      (funnel_data),
      .poison_o    (funnel_poison)
  );

  // --------------------------------------------------------------------------
  // Reductions
  // --------------------------------------------------------------------------

  logic                    red_idle;
  logic                    red_init_ready;
  logic                    red_src_ready;
  logic                    red_done;
  eew_e                    acc_eew;
  logic    [ChunkBits-1:0] red_acc;
  logic                    red_poison;
  fflags_t                 red_flags;

  ncv_perm_red #(
      .Lanes(Lanes)
  ) u_red (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .abort_i      (abort),
      .start_i      ((state_q == StReduce) && red_idle),
      .op_i         (op_q),
      .instr_i      (instr_q),
      .mask_i       (mask_q),
      .mask_poison_i(mask_poison_q),
      .last_beat_i  (last_beat_q),
      .init_valid_i (data_valid[PortOld]),
      .init_ready_o (red_init_ready),
      .init_i       (data[PortOld]),
      .src_valid_i  (data_valid[PortSrc]),
      .src_ready_o  (red_src_ready),
      .src_i        (data[PortSrc]),
      .idle_o       (red_idle),
      .done_o       (red_done),
      .acc_eew_o    (acc_eew),
      .acc_o        (red_acc),
      .poison_o     (red_poison),
      .flags_o      (red_flags)
  );

  // --------------------------------------------------------------------------
  // Mask instructions
  // --------------------------------------------------------------------------

  beat_t                       old_data;
  lane_mask_t                  old_poison;
  logic       [ ChunkBits-1:0] old_chunk;
  logic       [     Lanes-1:0] old_chunk_poison;
  logic       [ ChunkBits-1:0] bits_data;
  logic       [     Lanes-1:0] bits_poison;
  logic                        bits_consumed;
  logic                        bits_found;
  logic       [  MaskIndexW:0] bits_count;
  logic                        bits_first_valid;
  logic       [MaskIndexW-1:0] bits_first_index;

  assign old_data         = instr_q.vd_read ? data[PortOld].data : '1;
  assign old_poison       = instr_q.vd_read ? data[PortOld].poison : '0;
  assign old_chunk        = old_data[32'(pass_q)*ChunkBits+:ChunkBits];
  assign old_chunk_poison = old_poison[32'(pass_q)*Lanes+:Lanes];

  ncv_perm_mask #(
      .Lanes(Lanes)
  ) u_mask (
      .op_i             (op_q),
      .instr_i          (instr_q),
      .half_i           (beat_q[0]),
      .pass_i           (pass_q),
      .src_i            (data[PortSrc].data),
      .src_poison_i     (data[PortSrc].poison),
      .mask_i           (mask_q),
      .mask_poison_i    (mask_poison_q),
      .old_i            (old_chunk),
      .old_poison_i     (old_chunk_poison),
      .found_i          (found_q),
      .data_o           (bits_data),
      .poison_o         (bits_poison),
      .consumed_poison_o(bits_consumed),
      .found_o          (bits_found),
      .count_o          (bits_count),
      .first_valid_o    (bits_first_valid),
      .first_index_o    (bits_first_index)
  );

  logic                 iota_src_pop;
  logic                 iota_src_poison;
  logic [ChunkBits-1:0] iota_data;
  vl_t                  iota_count;

  ncv_perm_iota #(
      .Lanes(Lanes)
  ) u_iota (
      .op_i        (op_q),
      .instr_i     (instr_q),
      .beat_i      (beat_q),
      .last_beat_i (last_beat_q),
      .pass_i      (pass_q),
      .mask_i      (mask_q),
      .src_i       (data[PortSrc]),
      .count_i     (count_q),
      .src_pop_o   (iota_src_pop),
      .src_poison_o(iota_src_poison),
      .data_o      (iota_data),
      .count_o     (iota_count)
  );

  // --------------------------------------------------------------------------
  // Gather and compress
  // --------------------------------------------------------------------------

  logic        gather_src_ready;
  logic        gather_aux_ready;
  logic        gather_wr_valid;
  vrf_wr_req_t gather_wr;
  logic        gather_done;
  logic        gather_poison;

  ncv_perm_gather #(
      .Lanes(Lanes)
  ) u_gather (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .abort_i      (abort),
      .active_i     (gather_active),
      .op_i         (op_q),
      .instr_i      (instr_q),
      .last_beat_i  (last_beat_q),
      .mask_i       (mask_q),
      .mask_poison_i(mask_poison_q),
      .job_valid_o  (gather_job_valid),
      .job_ready_i  (gather_job_ready),
      .job_preg_o   (gather_job_preg),
      .job_beat_o   (gather_job_beat),
      .src_valid_i  (data_valid[PortSrc]),
      .src_ready_o  (gather_src_ready),
      .src_i        (data[PortSrc]),
      .aux_valid_i  (data_valid[PortOld]),
      .aux_ready_o  (gather_aux_ready),
      .aux_i        (data[PortOld]),
      .wr_valid_o   (gather_wr_valid),
      .wr_ready_i   (wr_space),
      .wr_o         (gather_wr),
      .done_o       (gather_done),
      .poison_o     (gather_poison)
  );

  // --------------------------------------------------------------------------
  // Destination beat
  // --------------------------------------------------------------------------

  dest_mode_e                   dest_mode;
  vrf_wr_req_t                  dest_wr;
  logic        [ ChunkBits-1:0] out_data;
  logic        [     Lanes-1:0] out_poison;
  logic        [ChunkBytes-1:0] byte_prestart;
  logic        [ChunkBytes-1:0] byte_tail;
  logic        [ChunkBytes-1:0] byte_kept_low;
  logic        [ChunkBytes-1:0] byte_mask_poison;

  always_comb begin
    unique case (state_q)
      StSlide:        dest_mode = DestSlide;
      StMoveToVector: dest_mode = DestToVector;
      StMaskBits:     dest_mode = DestMaskBits;
      StIota:         dest_mode = DestIota;
      StRedWrite:     dest_mode = DestReduce;
      default:        dest_mode = DestNone;
    endcase
  end

  ncv_perm_dest #(
      .Lanes(Lanes)
  ) u_dest (
      .mode_i         (dest_mode),
      .op_i           (op_q),
      .instr_i        (instr_q),
      .beat_i         (beat_q),
      .pass_i         (pass_q),
      .mask_i         (mask_q),
      .mask_poison_i  (mask_poison_q),
      .acc_eew_i      (acc_eew),
      .funnel_data_i  (funnel_data),
      .funnel_poison_i(funnel_poison),
      .old_data_i     (old_chunk),
      .old_poison_i   (old_chunk_poison),
      .acc_i          (red_acc),
      .acc_poison_i   (red_poison),
      .bits_data_i    (bits_data),
      .bits_poison_i  (bits_poison),
      .iota_data_i    (iota_data),
      .iota_poison_i  (unit_poison_q || iota_src_poison),
      .data_o         (out_data),
      .poison_o       (out_poison),
      .prestart_o     (byte_prestart),
      .tail_o         (byte_tail),
      .kept_low_o     (byte_kept_low),
      .mask_poison_o  (byte_mask_poison)
  );

  // --------------------------------------------------------------------------
  // Sequencing
  // --------------------------------------------------------------------------

  // Each step below is one pass of the destination beat. The operands stay
  // at the stream heads until the last pass, which alone needs room in the
  // write queue.
  logic old_ready;
  logic wr_room;
  logic vector_step;
  logic red_write_step;
  logic bits_step;
  logic iota_step;

  assign last_pass = Passes == 1 || pass_q == PassW'(Passes - 1);
  assign wr_room = wr_space || !last_pass;
  assign old_ready = !instr_q.vd_read || data_valid[PortOld];
  assign slide_step     = (state_q == StSlide) && wr_room && old_ready &&
                          (!cursor_hi_in || data_valid[PortSrc]);
  assign vector_step = (state_q == StMoveToVector) && wr_room && old_ready;
  assign red_write_step = (state_q == StRedWrite) && wr_room && old_ready;
  assign bits_step      = (state_q == StMaskBits) && data_valid[PortSrc] && old_ready &&
                          (wr_room || !is_mask_dest);
  assign iota_step      = (state_q == StIota) && wr_room && old_ready &&
                          ((op_q != PermIota) || data_valid[PortSrc]);
  assign wr_push = (last_pass && (slide_step || vector_step || red_write_step ||
                                  (bits_step && is_mask_dest) || iota_step)) ||
      (gather_active && gather_wr_valid);

  always_comb begin
    data_ready = '0;
    unique case (state_q)
      StMask: data_ready[PortSrc] = 1'b1;
      StSlidePrime: data_ready[PortSrc] = prime_read;
      StSlide: begin
        data_ready[PortSrc] = slide_step && last_pass && cursor_hi_in;
        data_ready[PortOld] = slide_step && last_pass && instr_q.vd_read;
      end
      StMoveToScalar: data_ready[PortSrc] = 1'b1;
      StMoveToVector: data_ready[PortOld] = vector_step && last_pass && instr_q.vd_read;
      StReduce: begin
        data_ready[PortSrc] = red_src_ready;
        data_ready[PortOld] = red_init_ready;
      end
      StRedWrite: data_ready[PortOld] = red_write_step && last_pass && instr_q.vd_read;
      StMaskBits: begin
        data_ready[PortSrc] = bits_step && last_pass;
        data_ready[PortOld] = bits_step && last_pass && instr_q.vd_read;
      end
      StIota: begin
        data_ready[PortSrc] = iota_step && iota_src_pop;
        data_ready[PortOld] = iota_step && last_pass && instr_q.vd_read;
      end
      StGather: begin
        data_ready[PortSrc] = gather_src_ready;
        data_ready[PortOld] = gather_aux_ready;
      end
      default: ;
    endcase
  end

  logic    status_fire;
  status_t status_d;
  xlen_t   element0;

  always_comb begin
    unique case (instr_q.sew)
      Ew8: element0 = xlen_t'($signed(data[PortSrc].data[7:0]));
      Ew16: element0 = xlen_t'($signed(data[PortSrc].data[15:0]));
      Ew32:
      element0 = (op_q == PermFmvFS) ? {32'hffff_ffff, data[PortSrc].data[31:0]} :
          xlen_t'($signed(data[PortSrc].data[31:0]));
      default: element0 = data[PortSrc].data[63:0];
    endcase
  end

  // First state of the accepted instruction, entered once its mask is loaded
  state_e start_state;

  always_comb begin
    if (uop_mask_bits) begin
      start_state = StMaskBits;
    end else if (uop_iota) begin
      start_state = StIota;
    end else if (uop_gather) begin
      start_state = StGather;
    end else if (uop_reduction) begin
      start_state = StReduce;
    end else if (uop_to_scalar) begin
      start_state = StMoveToScalar;
    end else if (uop_to_vector) begin
      start_state = StMoveToVector;
    end else begin
      start_state = StSlidePrime;
    end
  end

  xlen_t scalar_result_q;
  logic  scalar_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      after_mask_q    <= StIdle;
      last_beat_q     <= '0;
      poison_q        <= 1'b0;
      beat_q          <= '0;
      fflags_q        <= '0;
      found_q         <= 1'b0;
      count_q         <= '0;
      first_q         <= '0;
      unit_poison_q   <= 1'b0;
      scalar_result_q <= '0;
      scalar_valid_q  <= 1'b0;
    end else begin

      if (abort) begin
        state_q <= StIdle;
      end else begin
        unique case (state_q)
          StIdle: begin
            if (accept) begin
              last_beat_q    <= group_last;
              poison_q       <= 1'b0;
              beat_q         <= '0;
              fflags_q       <= '0;
              scalar_valid_q <= 1'b0;
              found_q        <= 1'b0;
              count_q        <= '0;
              first_q        <= '0;
              unit_poison_q  <= 1'b0;
              state_q        <= uop_loads_mask ? StMask : start_state;
              after_mask_q   <= start_state;
            end
          end

          StMask: begin
            if (data_valid[PortSrc] && mask_last) begin
              state_q <= after_mask_q;
            end
          end

          StSlidePrime: begin
            if (!prime_read || data_valid[PortSrc]) begin
              state_q <= StSlide;
            end
          end

          StSlide: begin
            if (slide_step) begin
              poison_q        <= poison_q || (|out_poison) ||
                                 (|(byte_mask_poison & ~byte_prestart & ~byte_kept_low &
                                    ~byte_tail));
              if (last_pass) begin
                beat_q <= beat_q + 1'b1;
                if (beat_q == last_beat_q) begin
                  state_q <= StDone;
                end
              end
            end
          end

          StMoveToScalar: begin
            if (data_valid[PortSrc]) begin
              scalar_result_q <= element0;
              scalar_valid_q  <= 1'b1;
              poison_q        <= poison_q || data[PortSrc].poison[0];
              state_q         <= StDone;
            end
          end

          StMoveToVector: begin
            if (vector_step) begin
              poison_q <= poison_q || (|out_poison);
              if (last_pass) begin
                beat_q <= beat_q + 1'b1;
                if (beat_q == last_beat_q) begin
                  state_q <= StDone;
                end
              end
            end
          end

          StReduce: begin
            if (red_done) begin
              fflags_q    <= red_flags;
              last_beat_q <= beat_idx_t'(BeatsPerReg - 1);
              beat_q      <= '0;
              state_q     <= StRedWrite;
            end
          end

          StRedWrite: begin
            if (red_write_step) begin
              poison_q <= poison_q || (|out_poison);
              if (last_pass) begin
                beat_q <= beat_q + 1'b1;
                if (beat_q == last_beat_q) begin
                  state_q <= StDone;
                end
              end
            end
          end

          StMaskBits: begin
            if (bits_step) begin
              found_q  <= bits_found;
              count_q  <= count_q + vl_t'(bits_count);
              poison_q <= poison_q || bits_consumed || (is_mask_dest && (|out_poison));
              if (bits_first_valid && !found_q) begin
                first_q <= (ElemW'(beat_q[0]) << $clog2(BeatBits)) |
                    (ElemW'(pass_q) << MaskIndexW) | ElemW'(bits_first_index);
              end
              if (last_pass) begin
                beat_q <= beat_q + 1'b1;
                if (beat_q == last_beat_q) begin
                  scalar_valid_q <= !is_mask_dest;
                  state_q        <= StDone;
                end
              end
            end
          end

          StIota: begin
            if (iota_step) begin
              count_q <= iota_count;
              unit_poison_q <= unit_poison_q || iota_src_poison;
              poison_q      <= poison_q || iota_src_poison || (|out_poison) ||
                               (|(byte_mask_poison & ~byte_prestart & ~byte_tail));
              if (last_pass) begin
                beat_q <= beat_q + 1'b1;
                if (beat_q == last_beat_q) begin
                  state_q <= StDone;
                end
              end
            end
          end

          StGather: begin
            if (gather_done) begin
              poison_q <= poison_q || gather_poison;
              state_q  <= StDone;
            end
          end

          StDone: begin
            if (wr_count == '0) begin
              state_q <= StIdle;
            end
          end

          default: state_q <= StIdle;
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pass buffer and write request
  // --------------------------------------------------------------------------

  beat_t      dest_data;
  lane_mask_t dest_poison;

  if (Passes == 1) begin : g_whole
    assign pass_q      = '0;
    assign dest_data   = out_data;
    assign dest_poison = out_poison;
  end else begin : g_passes
    logic [             PassW-1:0] pass_count_q;
    logic [BeatBits-ChunkBits-1:0] low_data_q;
    logic [    NumLanes-Lanes-1:0] low_poison_q;
    logic                          spread_q;
    logic                          spread;
    logic                          pass_step;

    assign pass_step = slide_step || vector_step || red_write_step || bits_step || iota_step;

    // A scan that consumes a poisoned lane poisons every lane of its beat,
    // including the passes already taken
    assign spread = spread_q ||
        ((state_q == StMaskBits) && (op_q inside {PermMsbf, PermMsif, PermMsof}) && bits_consumed);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pass_count_q <= '0;
        low_data_q   <= '0;
        low_poison_q <= '0;
        spread_q     <= 1'b0;
      end else if (abort || (state_q == StIdle)) begin
        pass_count_q <= '0;
        spread_q <= 1'b0;
      end else if (pass_step) begin
        if (last_pass) begin
          pass_count_q <= '0;
          spread_q <= 1'b0;
        end else begin
          pass_count_q                                       <= pass_count_q + 1'b1;
          spread_q                                           <= spread;
          low_data_q[32'(pass_count_q)*ChunkBits+:ChunkBits] <= out_data;
          low_poison_q[32'(pass_count_q)*Lanes+:Lanes]       <= out_poison;
        end
      end
    end

    assign pass_q      = pass_count_q;
    assign dest_data   = {out_data, low_data_q};
    assign dest_poison = {out_poison, low_poison_q} | {NumLanes{spread}};
  end

  always_comb begin
    dest_wr.preg   = instr_q.vd_preg[beat_q[BeatIdxW-1:1]];
    dest_wr.beat   = beat_q[0];
    dest_wr.data   = dest_data;
    dest_wr.poison = dest_poison;
    dest_wr.rob_id = instr_q.rob_id;
    dest_wr.last   = (beat_q == last_beat_q);
  end

  assign wr_entry = gather_active ? gather_wr : dest_wr;

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------

  assign status_fire = (state_q == StDone) && (wr_count == '0) && !abort;

  always_comb begin
    status_d              = '0;
    status_d.rob_id       = instr_q.rob_id;
    status_d.exc          = poison_q;
    status_d.cause        = poison_q ? CauseHwError : CauseNone;
    status_d.scalar_valid = scalar_valid_q;
    status_d.scalar       = scalar_result_q;
    status_d.fflags       = fflags_q;
    if (op_q == PermCpop) begin
      status_d.scalar = xlen_t'(count_q);
    end else if (op_q == PermFirst) begin
      status_d.scalar = found_q ? xlen_t'(first_q) : '1;
    end
  end

  assign status_valid_o = status_fire;
  assign status_o       = status_d;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The shared types follow NcvCfg, and only the lane count may differ
  initial begin
    ncv_cfg_t full_cfg;
    full_cfg       = Cfg;
    full_cfg.lanes = NumLanes;
    assert (full_cfg == NcvCfg)
    else $fatal(1, "ncv_perm: the shared types are sized for NcvCfg");
  end

  supported_op_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    accept |-> perm_op_e'(uop_i.uop.op) inside {PermSlideup, PermSlidedown, PermSlide1up,
        PermSlide1down, PermFslide1up, PermFslide1down, PermMvXS, PermMvSX, PermFmvFS,
        PermFmvSF, PermRedsum, PermRedand, PermRedor, PermRedxor, PermRedminu, PermRedmin,
        PermRedmaxu, PermRedmax, PermWredsumu, PermWredsum, PermFredusum, PermFredosum,
        PermFredmin, PermFredmax, PermFwredusum, PermFwredosum, PermMand, PermMnand, PermMandn,
        PermMxor, PermMor, PermMnor, PermMorn, PermMxnor, PermCpop, PermFirst, PermMsbf, PermMsif,
        PermMsof, PermIota, PermId, PermRgather, PermRgatherei16, PermCompress}
  );

  write_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_push |-> wr_space);

  pass_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == StIdle) |-> pass_q == '0);

  wr_stable_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    wr_valid_o && !wr_ready_i && !abort |=> wr_valid_o && $stable(
      wr_o
  ));
`endif

endmodule

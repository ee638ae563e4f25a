// ============================================================================
// ncv_perm.sv
// Cross-lane permutation, mask and reduction unit
// ============================================================================

module ncv_perm
  import ncv_pkg::*;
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
  localparam int unsigned ByteAddrW = BeatIdxW + $clog2(BeatBytes);
  localparam int unsigned LaneBytes = LaneBits / 8;
  localparam logic signed [CursorW-1:0] CursorOne = CursorW'(1);

  typedef enum logic [4:0] {
    StIdle,
    StMask,
    StSlidePrime,
    StSlide,
    StMoveToScalar,
    StMoveToVector,
    StRedInit,
    StRedAccumulate,
    StRedFold,
    StRedFinal,
    StRedWrite,
    StMaskBits,
    StIota,
    StGather,
    StDone
  } state_e;

  typedef enum logic [2:0] {
    SelFunnel,
    SelOld,
    SelOnes,
    SelZero,
    SelScalar,
    SelAccumulator,
    SelUnit
  } byte_sel_e;

  // --------------------------------------------------------------------------
  // Instruction register
  // --------------------------------------------------------------------------

  state_e                       state_q;
  perm_op_e                     op_q;
  rob_id_t                      rob_id_q;
  eew_e                         sew_q;
  logic                         masked_q;
  logic                         vta_q;
  logic                         vma_q;
  logic                         vd_read_q;
  vl_t                          vl_q;
  elem_idx_t                    vstart_q;
  vl_t                          vlmax_q;
  vl_t                          offset_q;
  xlen_t                        scalar_q;
  preg_t       [  MaxGroup-1:0] vd_preg_q;
  beat_idx_t                    last_beat_q;
  logic        [      Vlen-1:0] mask_q;
  logic        [2*NumLanes-1:0] mask_lane_poison_q;
  logic                         poison_q;

  // Slide window
  logic signed [   CursorW-1:0] cursor_q;
  logic        [           4:0] shift_q;
  beat_t                        window_q;
  lane_mask_t                   window_poison_q;
  beat_idx_t                    beat_q;

  // Reduction
  beat_t                        acc_q;
  beat_t                        init_q;
  logic                         half_q;
  logic        [           2:0] fold_q;
  logic                         acc_poison_q;

  logic        [           1:0] mask_beat_q;

  // Mask instructions
  logic                         found_q;
  vl_t                          count_q;
  logic        [     ElemW-1:0] first_q;
  logic                         unit_poison_q;

  // Gather and compress
  logic                         use_scalar_q;
  preg_t       [  MaxGroup-1:0] vs2_preg_q;
  preg_t       [  MaxGroup-1:0] vd_old_preg_q;


  // Decode of the op
  logic                         is_slide_up;
  logic                         is_slide_down;
  logic                         is_slide1;
  logic                         is_fp_scalar;
  logic                         is_reduction;
  logic                         is_widening_red;
  logic                         is_mask_bits;
  logic                         is_mask_dest;
  logic                         is_iota;
  logic                         is_gather;

  always_comb begin
    is_slide_up = op_q inside {PermSlideup, PermSlide1up, PermFslide1up};
    is_slide_down = op_q inside {PermSlidedown, PermSlide1down, PermFslide1down};
    is_slide1 = op_q inside {PermSlide1up, PermSlide1down, PermFslide1up, PermFslide1down};
    is_fp_scalar = op_q inside {PermFslide1up, PermFslide1down, PermFmvSF};
    is_reduction    = op_q inside {PermRedsum, PermRedand, PermRedor, PermRedxor,
                                   PermRedminu, PermRedmin, PermRedmaxu, PermRedmax,
                                   PermWredsumu, PermWredsum};
    is_widening_red = op_q inside {PermWredsumu, PermWredsum};
    is_mask_bits    = op_q inside {PermMand, PermMnand, PermMandn, PermMxor, PermMor, PermMnor,
                                   PermMorn, PermMxnor, PermCpop, PermFirst, PermMsbf, PermMsif,
                                   PermMsof};
    is_mask_dest = is_mask_bits && !(op_q inside {PermCpop, PermFirst});
    is_iota = op_q inside {PermIota, PermId};
    is_gather = op_q inside {PermRgather, PermRgatherei16, PermCompress};
  end

  // --------------------------------------------------------------------------
  // Read streams
  // --------------------------------------------------------------------------

  logic              abort;
  logic        [1:0] job_ready;
  logic        [1:0] data_valid;
  logic        [1:0] data_ready;
  vrf_rd_rsp_t [1:0] data;

  assign abort = (state_q != StIdle) && flush_hits(flush_i, rob_id_q);

  // Heads of the job queues filled at accept
  logic                     src_head_valid;
  preg_t     [MaxGroup-1:0] src_head_preg;
  beat_idx_t                src_head_first;
  beat_idx_t                src_head_last;
  logic                     old_head_valid;
  preg_t     [MaxGroup-1:0] old_head_preg;
  beat_idx_t                old_head_first;
  beat_idx_t                old_head_last;

  // vrgather issues its own single-beat reads on the source port
  logic                     gather_active;
  logic                     gather_job_valid;
  preg_t     [MaxGroup-1:0] gather_job_preg;
  beat_idx_t                gather_job_beat;
  logic                     src_job_valid;
  preg_t     [MaxGroup-1:0] src_job_preg;
  beat_idx_t                src_job_first;
  beat_idx_t                src_job_last;

  assign gather_active = (state_q == StGather);

  always_comb begin
    if (gather_active && (op_q != PermCompress)) begin
      src_job_valid = gather_job_valid;
      src_job_preg  = gather_job_preg;
      src_job_first = gather_job_beat;
      src_job_last  = gather_job_beat;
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
      .abort_i       (abort),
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
      .data_valid_o  (data_valid[PortSrc]),
      .data_ready_i  (data_ready[PortSrc]),
      .data_o        (data[PortSrc])
  );

  ncv_perm_rdstream u_old_stream (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort),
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
      .data_valid_o  (data_valid[PortOld]),
      .data_ready_i  (data_ready[PortOld]),
      .data_o        (data[PortOld])
  );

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

  ncv_perm_jobs #(
      .CursorW(CursorW)
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .abort_i     (abort),
      .accept_i    (accept),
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
      .group_last_o(group_last),
      .vlmax_o     (uop_vlmax),
      .offset_o    (uop_offset),
      .cursor_o    (first_cursor),
      .shift_o     (first_shift),
      .reduction_o (uop_reduction),
      .to_scalar_o (uop_to_scalar),
      .to_vector_o (uop_to_vector),
      .mask_bits_o (uop_mask_bits),
      .iota_o      (uop_iota),
      .gather_o    (uop_gather),
      .loads_mask_o(uop_loads_mask)
  );

  // --------------------------------------------------------------------------
  // Element classification of the current destination beat
  // --------------------------------------------------------------------------

  xlen_t                      scalar_value;
  logic  [BeatBytes-1:0]      byte_active;
  logic  [BeatBytes-1:0]      byte_prestart;
  logic  [BeatBytes-1:0]      byte_tail;
  logic  [BeatBytes-1:0]      byte_first_elem;
  logic  [BeatBytes-1:0]      byte_last_body;
  logic  [BeatBytes-1:0]      byte_below_offset;
  logic  [BeatBytes-1:0]      byte_past_source;
  logic  [BeatBytes-1:0]      byte_kept_low;
  logic  [BeatBytes-1:0]      byte_mask_poison;
  logic  [BeatBytes-1:0][3:0] byte_in_elem;
  logic  [          3:0]      sew_bytes;

  assign sew_bytes = eew_bytes(sew_q);

  // Body elements below the offset of vslideup keep their old value, ahead
  // of the mask policy
  assign byte_kept_low = (op_q == PermSlideup) ? byte_below_offset : '0;

  // FP32 scalars that are not NaN-boxed read as the canonical NaN
  always_comb begin
    scalar_value = scalar_q;
    if (is_fp_scalar && (sew_q == Ew32) && (scalar_q[63:32] != 32'hffff_ffff)) begin
      scalar_value = xlen_t'(32'h7fc0_0000);
    end
  end

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < BeatBytes; byte_idx++) begin
      automatic logic [ByteAddrW-1:0] byte_addr = {beat_q, 5'(byte_idx)};
      automatic vl_t                  elem = vl_t'(byte_addr) >> sew_q;
      byte_in_elem[byte_idx]      = 4'(byte_idx) & (sew_bytes - 4'd1);
      byte_prestart[byte_idx]     = elem < vl_t'(vstart_q);
      byte_tail[byte_idx]         = elem >= vl_q;
      byte_active[byte_idx]       = !masked_q || mask_q[elem[ElemW-1:0]];
      byte_first_elem[byte_idx]   = (elem == '0);
      byte_last_body[byte_idx]    = (elem == vl_q - vl_t'(1));
      byte_below_offset[byte_idx] = elem < offset_q;
      byte_past_source[byte_idx]  = (elem + offset_q) >= vlmax_q;
      byte_mask_poison[byte_idx]  = masked_q && mask_lane_poison_q[elem[ElemW-1:6]];
    end
  end

  // --------------------------------------------------------------------------
  // Slide funnel
  // --------------------------------------------------------------------------

  logic                            cursor_hi_in;
  beat_t                           hi_beat_data;
  lane_mask_t                      hi_beat_poison;
  logic       [BeatBytes-1:0][5:0] funnel_index;
  beat_t                           funnel_data;
  logic       [BeatBytes-1:0]      funnel_poison;

  assign cursor_hi_in = ((cursor_q + CursorOne) >= 0) && ((cursor_q + CursorOne) <= $signed(
      CursorW'(last_beat_q)
  ));
  assign hi_beat_data = cursor_hi_in ? data[PortSrc].data : '0;
  assign hi_beat_poison = cursor_hi_in ? data[PortSrc].poison : '0;

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < BeatBytes; byte_idx++) begin
      funnel_index[byte_idx] = 6'(shift_q) + 6'(byte_idx);
    end
  end

  ncv_perm_xbar u_funnel (
      .low_i        (window_q),
      .low_poison_i (window_poison_q),
      .high_i       (hi_beat_data),
      .high_poison_i(hi_beat_poison),
      .index_i      (funnel_index),
      .zero_i       ('0),
      .data_o       (funnel_data),
      .poison_o     (funnel_poison)
  );

  // --------------------------------------------------------------------------
  // Reduction datapath
  // --------------------------------------------------------------------------

  eew_e                  acc_eew;
  logic  [BeatBytes-1:0] red_poison;
  beat_t                 red_identity;
  beat_t                 alu_result;

  ncv_perm_reduce u_reduce (
      .op_i         (op_q),
      .sew_i        (sew_q),
      .beat_i       (beat_q),
      .half_i       (half_q),
      .vl_i         (vl_q),
      .masked_i     (masked_q),
      .mask_i       (mask_q),
      .mask_poison_i(mask_lane_poison_q),
      .src_i        (data[PortSrc]),
      .acc_i        (acc_q),
      .init_i       (init_q),
      .fold_i       (fold_q),
      .fold_step_i  (state_q == StRedFold),
      .final_step_i (state_q == StRedFinal),
      .acc_eew_o    (acc_eew),
      .identity_o   (red_identity),
      .poison_o     (red_poison),
      .result_o     (alu_result)
  );

  // --------------------------------------------------------------------------
  // Mask instructions
  // --------------------------------------------------------------------------

  beat_t            old_data;
  lane_mask_t       old_poison;
  beat_t            bits_data;
  lane_mask_t       bits_poison;
  logic             bits_consumed;
  logic             bits_found;
  logic       [8:0] bits_count;
  logic             bits_first_valid;
  logic       [7:0] bits_first_index;
  beat_t            mask_half;
  lane_mask_t       mask_half_poison;

  assign old_data = vd_read_q ? data[PortOld].data : '1;
  assign old_poison = vd_read_q ? data[PortOld].poison : '0;

  assign mask_half = beat_q[0] ? mask_q[Vlen-1:BeatBits] : mask_q[BeatBits-1:0];
  assign mask_half_poison = beat_q[0] ? mask_lane_poison_q[2*NumLanes-1:NumLanes] :
                                        mask_lane_poison_q[NumLanes-1:0];

  ncv_perm_mask u_mask (
      .op_i             (op_q),
      .half_i           (beat_q[0]),
      .vl_i             (vl_q),
      .vstart_i         (vstart_q),
      .masked_i         (masked_q),
      .vma_i            (vma_q),
      .src_i            (data[PortSrc].data),
      .src_poison_i     (data[PortSrc].poison),
      .other_i          (mask_half),
      .other_poison_i   (mask_half_poison),
      .old_i            (old_data),
      .old_poison_i     (old_poison),
      .found_i          (found_q),
      .data_o           (bits_data),
      .poison_o         (bits_poison),
      .consumed_poison_o(bits_consumed),
      .found_o          (bits_found),
      .count_o          (bits_count),
      .first_valid_o    (bits_first_valid),
      .first_index_o    (bits_first_index)
  );

  // Element g * E of viota.m sits at bit g * E of the mask, and E source
  // bits are taken from the mask beat at the head of the stream.
  vl_t                      iota_first;
  logic  [MaxBeatElems-1:0] iota_bits;
  logic  [MaxBeatElems-1:0] iota_active;
  logic                     iota_src_pop;
  logic                     iota_src_used;
  logic                     iota_src_poison;
  beat_t                    iota_data;
  vl_t                      iota_count;

  always_comb begin
    automatic logic [7:0] bit_offset;
    iota_first = vl_t'(beat_q) << (3'd5 - 3'(sew_q));
    bit_offset = iota_first[7:0];
    iota_bits = MaxBeatElems'(data[PortSrc].data >> bit_offset);
    iota_active = masked_q ? MaxBeatElems'(mask_q >> iota_first) : '1;
    iota_src_used = (op_q == PermIota) && (iota_first < vl_q);
    iota_src_pop  = (op_q == PermIota) &&
                    ((8'(bit_offset + (8'd32 >> sew_q)) == 8'd0) || (beat_q == last_beat_q));
    iota_src_poison = iota_src_used && data[PortSrc].poison[bit_offset[7:6]];
  end

  ncv_perm_iota u_iota (
      .index_i     (op_q == PermId),
      .sew_i       (sew_q),
      .first_elem_i(iota_first),
      .vl_i        (vl_q),
      .bits_i      (iota_bits),
      .active_i    (iota_active),
      .count_i     (count_q),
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

  ncv_perm_gather u_gather (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .abort_i      (abort),
      .active_i     (gather_active),
      .op_i         (op_q),
      .sew_i        (sew_q),
      .vl_i         (vl_q),
      .vstart_i     (vstart_q),
      .vlmax_i      (vlmax_q),
      .masked_i     (masked_q),
      .vta_i        (vta_q),
      .vma_i        (vma_q),
      .vd_read_i    (vd_read_q),
      .use_scalar_i (use_scalar_q),
      .scalar_i     (scalar_q),
      .vs2_preg_i   (vs2_preg_q),
      .vd_old_preg_i(vd_old_preg_q),
      .vd_preg_i    (vd_preg_q),
      .rob_id_i     (rob_id_q),
      .last_beat_i  (last_beat_q),
      .mask_i       (mask_q),
      .mask_poison_i(mask_lane_poison_q),
      .job_valid_o  (gather_job_valid),
      .job_ready_i  (job_ready[PortSrc]),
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

  byte_sel_e  [BeatBytes-1:0] byte_sel;
  beat_t                      out_data;
  logic       [BeatBytes-1:0] out_byte_poison;
  lane_mask_t                 out_poison;

  always_comb begin
    automatic logic [3:0] acc_bytes = eew_bytes(acc_eew);
    for (int unsigned byte_idx = 0; byte_idx < BeatBytes; byte_idx++) begin
      automatic byte_sel_e tail_sel = vta_q ? SelOnes : SelOld;
      byte_sel[byte_idx] = SelOld;

      unique case (state_q)
        StSlide: begin
          if (byte_prestart[byte_idx]) begin
            byte_sel[byte_idx] = SelOld;
          end else if (byte_tail[byte_idx]) begin
            byte_sel[byte_idx] = tail_sel;
          end else if (byte_kept_low[byte_idx]) begin
            byte_sel[byte_idx] = SelOld;
          end else if (!byte_active[byte_idx]) begin
            byte_sel[byte_idx] = vma_q ? SelOnes : SelOld;
          end else if (is_slide1 && is_slide_up && byte_first_elem[byte_idx]) begin
            byte_sel[byte_idx] = SelScalar;
          end else if (is_slide1 && is_slide_down && byte_last_body[byte_idx]) begin
            byte_sel[byte_idx] = SelScalar;
          end else if (is_slide_down && byte_past_source[byte_idx]) begin
            byte_sel[byte_idx] = SelZero;
          end else begin
            byte_sel[byte_idx] = SelFunnel;
          end
        end
        StMoveToVector: begin
          if (byte_prestart[byte_idx]) begin
            byte_sel[byte_idx] = SelOld;
          end else if (byte_first_elem[byte_idx]) begin
            byte_sel[byte_idx] = SelScalar;
          end else begin
            byte_sel[byte_idx] = tail_sel;
          end
        end
        StMaskBits: byte_sel[byte_idx] = SelUnit;
        StIota: begin
          if (byte_prestart[byte_idx]) begin
            byte_sel[byte_idx] = SelOld;
          end else if (byte_tail[byte_idx]) begin
            byte_sel[byte_idx] = tail_sel;
          end else if (!byte_active[byte_idx]) begin
            byte_sel[byte_idx] = vma_q ? SelOnes : SelOld;
          end else begin
            byte_sel[byte_idx] = SelUnit;
          end
        end
        StRedWrite: begin
          if ((beat_q == '0) && (5'(byte_idx) < 5'(acc_bytes))) begin
            byte_sel[byte_idx] = SelAccumulator;
          end else begin
            byte_sel[byte_idx] = tail_sel;
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < BeatBytes; byte_idx++) begin
      automatic logic [1:0] lane = 2'(byte_idx / LaneBytes);
      unique case (byte_sel[byte_idx])
        SelFunnel: begin
          out_data[8*byte_idx+:8]   = funnel_data[8*byte_idx+:8];
          out_byte_poison[byte_idx] = funnel_poison[byte_idx];
        end
        SelOnes: begin
          out_data[8*byte_idx+:8]   = 8'hff;
          out_byte_poison[byte_idx] = 1'b0;
        end
        SelZero: begin
          out_data[8*byte_idx+:8]   = 8'h00;
          out_byte_poison[byte_idx] = 1'b0;
        end
        SelScalar: begin
          out_data[8*byte_idx+:8]   = scalar_value[8*byte_in_elem[byte_idx]+:8];
          out_byte_poison[byte_idx] = 1'b0;
        end
        SelAccumulator: begin
          out_data[8*byte_idx+:8]   = acc_q[8*byte_idx+:8];
          out_byte_poison[byte_idx] = acc_poison_q;
        end
        SelUnit: begin
          if (state_q == StMaskBits) begin
            out_data[8*byte_idx+:8]   = bits_data[8*byte_idx+:8];
            out_byte_poison[byte_idx] = bits_poison[lane];
          end else begin
            out_data[8*byte_idx+:8]   = iota_data[8*byte_idx+:8];
            out_byte_poison[byte_idx] = unit_poison_q || iota_src_poison;
          end
        end
        default: begin
          out_data[8*byte_idx+:8]   = old_data[8*byte_idx+:8];
          out_byte_poison[byte_idx] = old_poison[lane];
        end
      endcase
    end

    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      out_poison[lane] = |out_byte_poison[lane*LaneBytes+:LaneBytes];
    end
  end

  always_comb begin
    wr_entry = gather_wr;
    if (!gather_active) begin
      wr_entry.preg   = vd_preg_q[beat_q[BeatIdxW-1:1]];
      wr_entry.beat   = beat_q[0];
      wr_entry.data   = out_data;
      wr_entry.poison = out_poison;
      wr_entry.rob_id = rob_id_q;
      wr_entry.last   = (beat_q == last_beat_q);
    end
  end

  // --------------------------------------------------------------------------
  // Sequencing
  // --------------------------------------------------------------------------

  logic old_ready;
  logic slide_step;
  logic vector_step;
  logic red_write_step;
  logic acc_step;
  logic bits_step;
  logic iota_step;

  assign old_ready = !vd_read_q || data_valid[PortOld];
  assign slide_step     = (state_q == StSlide) && wr_space && old_ready &&
                          (!cursor_hi_in || data_valid[PortSrc]);
  assign vector_step = (state_q == StMoveToVector) && wr_space && old_ready;
  assign red_write_step = (state_q == StRedWrite) && wr_space && old_ready;
  assign acc_step = (state_q == StRedAccumulate) && data_valid[PortSrc];
  assign bits_step      = (state_q == StMaskBits) && data_valid[PortSrc] && old_ready &&
                          (wr_space || !is_mask_dest);
  assign iota_step      = (state_q == StIota) && wr_space && old_ready &&
                          ((op_q != PermIota) || data_valid[PortSrc]);
  assign wr_push = slide_step || vector_step || red_write_step || (bits_step && is_mask_dest) ||
      iota_step || (gather_active && gather_wr_valid);

  always_comb begin
    data_ready = '0;
    unique case (state_q)
      StMask: data_ready[PortSrc] = 1'b1;
      StSlidePrime:
      data_ready[PortSrc] = (cursor_q >= 0) && (cursor_q <= $signed(CursorW'(last_beat_q)));
      StSlide: begin
        data_ready[PortSrc] = slide_step && cursor_hi_in;
        data_ready[PortOld] = slide_step && vd_read_q;
      end
      StMoveToScalar: data_ready[PortSrc] = 1'b1;
      StMoveToVector: data_ready[PortOld] = vector_step && vd_read_q;
      StRedInit: data_ready[PortOld] = 1'b1;
      StRedAccumulate: data_ready[PortSrc] = acc_step && (!is_widening_red || half_q);
      StRedWrite: data_ready[PortOld] = red_write_step && vd_read_q;
      StMaskBits: begin
        data_ready[PortSrc] = bits_step;
        data_ready[PortOld] = bits_step && vd_read_q;
      end
      StIota: begin
        data_ready[PortSrc] = iota_step && iota_src_pop;
        data_ready[PortOld] = iota_step && vd_read_q;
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
    unique case (sew_q)
      Ew8: element0 = xlen_t'($signed(data[PortSrc].data[7:0]));
      Ew16: element0 = xlen_t'($signed(data[PortSrc].data[15:0]));
      Ew32:
      element0 = (op_q == PermFmvFS) ? {32'hffff_ffff, data[PortSrc].data[31:0]} :
          xlen_t'($signed(data[PortSrc].data[31:0]));
      default: element0 = data[PortSrc].data[63:0];
    endcase
  end

  xlen_t scalar_result_q;
  logic  scalar_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= StIdle;
      op_q               <= PermSlideup;
      rob_id_q           <= '0;
      sew_q              <= Ew8;
      masked_q           <= 1'b0;
      vta_q              <= 1'b0;
      vma_q              <= 1'b0;
      vd_read_q          <= 1'b0;
      vl_q               <= '0;
      vstart_q           <= '0;
      vlmax_q            <= '0;
      offset_q           <= '0;
      scalar_q           <= '0;
      vd_preg_q          <= '0;
      last_beat_q        <= '0;
      mask_q             <= '0;
      mask_lane_poison_q <= '0;
      poison_q           <= 1'b0;
      cursor_q           <= '0;
      shift_q            <= '0;
      window_q           <= '0;
      window_poison_q    <= '0;
      beat_q             <= '0;
      acc_q              <= '0;
      init_q             <= '0;
      half_q             <= 1'b0;
      fold_q             <= '0;
      acc_poison_q       <= 1'b0;
      mask_beat_q        <= '0;
      found_q            <= 1'b0;
      count_q            <= '0;
      first_q            <= '0;
      unit_poison_q      <= 1'b0;
      use_scalar_q       <= 1'b0;
      vs2_preg_q         <= '0;
      vd_old_preg_q      <= '0;
      scalar_result_q    <= '0;
      scalar_valid_q     <= 1'b0;
    end else begin

      if (abort) begin
        state_q <= StIdle;
      end else begin
        unique case (state_q)
          StIdle: begin
            if (accept) begin
              op_q               <= perm_op_e'(uop_i.uop.op);
              rob_id_q           <= uop_i.rob_id;
              sew_q              <= uop_i.uop.sew;
              masked_q           <= uop_i.uop.masked;
              vta_q              <= uop_i.uop.vta;
              vma_q              <= uop_i.uop.vma;
              vd_read_q          <= uop_i.uop.vd_read;
              vl_q               <= uop_i.uop.vl;
              vstart_q           <= uop_i.uop.vstart;
              vlmax_q            <= uop_vlmax;
              offset_q           <= uop_offset;
              scalar_q           <= uop_i.uop.scalar;
              vd_preg_q          <= uop_i.vd_preg;
              last_beat_q        <= group_last;
              mask_q             <= '1;
              mask_lane_poison_q <= '0;
              poison_q           <= 1'b0;
              cursor_q           <= first_cursor;
              shift_q            <= first_shift;
              window_q           <= '0;
              window_poison_q    <= '0;
              beat_q             <= '0;
              half_q             <= 1'b0;
              fold_q             <= '0;
              acc_poison_q       <= 1'b0;
              mask_beat_q        <= '0;
              scalar_valid_q     <= 1'b0;
              acc_q              <= '0;
              found_q            <= 1'b0;
              count_q            <= '0;
              first_q            <= '0;
              unit_poison_q      <= 1'b0;
              use_scalar_q       <= uop_i.uop.use_scalar;
              vs2_preg_q         <= uop_i.vs2_preg;
              vd_old_preg_q      <= uop_i.vd_old_preg;
              if (uop_loads_mask) begin
                state_q <= StMask;
              end else if (uop_mask_bits) begin
                state_q <= StMaskBits;
              end else if (uop_iota) begin
                state_q <= StIota;
              end else if (uop_gather) begin
                state_q <= StGather;
              end else if (uop_reduction) begin
                state_q <= StRedInit;
              end else if (uop_to_scalar) begin
                state_q <= StMoveToScalar;
              end else if (uop_to_vector) begin
                state_q <= StMoveToVector;
              end else begin
                state_q <= StSlidePrime;
              end
            end
          end

          StMask: begin
            if (data_valid[PortSrc]) begin
              if (mask_beat_q[0]) begin
                mask_q[Vlen-1:BeatBits]                   <= data[PortSrc].data;
                mask_lane_poison_q[2*NumLanes-1:NumLanes] <= data[PortSrc].poison;
              end else begin
                mask_q[BeatBits-1:0]             <= data[PortSrc].data;
                mask_lane_poison_q[NumLanes-1:0] <= data[PortSrc].poison;
              end
              mask_beat_q <= mask_beat_q + 2'd1;
              if (mask_beat_q[0]) begin
                if (is_reduction) begin
                  state_q <= StRedInit;
                end else if (is_mask_bits) begin
                  state_q <= StMaskBits;
                end else if (is_iota) begin
                  state_q <= StIota;
                end else if (is_gather) begin
                  state_q <= StGather;
                end else begin
                  state_q <= StSlidePrime;
                end
              end
            end
          end

          StSlidePrime: begin
            if (!data_ready[PortSrc]) begin
              window_q        <= '0;
              window_poison_q <= '0;
              state_q         <= StSlide;
            end else if (data_valid[PortSrc]) begin
              window_q        <= data[PortSrc].data;
              window_poison_q <= data[PortSrc].poison;
              state_q         <= StSlide;
            end
          end

          StSlide: begin
            if (slide_step) begin
              window_q <= hi_beat_data;
              window_poison_q <= hi_beat_poison;
              cursor_q <= cursor_q + CursorOne;
              poison_q        <= poison_q || (|out_poison) ||
                                 (|(byte_mask_poison & ~byte_prestart & ~byte_kept_low &
                                    ~byte_tail));
              beat_q <= beat_q + 1'b1;
              if (beat_q == last_beat_q) begin
                state_q <= StDone;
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
              beat_q   <= beat_q + 1'b1;
              if (beat_q == last_beat_q) begin
                state_q <= StDone;
              end
            end
          end

          StRedInit: begin
            if (data_valid[PortOld]) begin
              init_q       <= data[PortOld].data;
              acc_poison_q <= data[PortOld].poison[0] || poison_q;
              acc_q        <= red_identity;
              state_q      <= StRedAccumulate;
            end
          end

          StRedAccumulate: begin
            if (acc_step) begin
              acc_q        <= alu_result;
              acc_poison_q <= acc_poison_q || (|red_poison);
              half_q       <= is_widening_red && !half_q;
              if (!is_widening_red || half_q) begin
                beat_q <= beat_q + 1'b1;
                if (beat_q == last_beat_q) begin
                  beat_q  <= '0;
                  fold_q  <= '0;
                  state_q <= StRedFold;
                end
              end
            end
          end

          StRedFold: begin
            acc_q  <= alu_result;
            fold_q <= fold_q + 3'd1;
            if (fold_q == 3'(4 - 32'(acc_eew))) begin
              state_q <= StRedFinal;
            end
          end

          StRedFinal: begin
            acc_q       <= alu_result;
            last_beat_q <= beat_idx_t'(BeatsPerReg - 1);
            beat_q      <= '0;
            state_q     <= StRedWrite;
          end

          StRedWrite: begin
            if (red_write_step) begin
              poison_q <= poison_q || (|out_poison);
              beat_q   <= beat_q + 1'b1;
              if (beat_q == last_beat_q) begin
                state_q <= StDone;
              end
            end
          end

          StMaskBits: begin
            if (bits_step) begin
              found_q  <= bits_found;
              count_q  <= count_q + vl_t'(bits_count);
              poison_q <= poison_q || bits_consumed || (is_mask_dest && (|out_poison));
              if (bits_first_valid && !found_q) begin
                first_q <= {beat_q[0], bits_first_index};
              end
              beat_q <= beat_q + 1'b1;
              if (beat_q == last_beat_q) begin
                scalar_valid_q <= !is_mask_dest;
                state_q        <= StDone;
              end
            end
          end

          StIota: begin
            if (iota_step) begin
              count_q <= iota_count;
              unit_poison_q <= unit_poison_q || iota_src_poison;
              poison_q      <= poison_q || iota_src_poison || (|out_poison) ||
                               (|(byte_mask_poison & ~byte_prestart & ~byte_tail));
              beat_q <= beat_q + 1'b1;
              if (beat_q == last_beat_q) begin
                state_q <= StDone;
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
  // Status
  // --------------------------------------------------------------------------

  assign status_fire = (state_q == StDone) && (wr_count == '0) && !abort;

  always_comb begin
    status_d              = '0;
    status_d.rob_id       = rob_id_q;
    status_d.exc          = poison_q;
    status_d.cause        = poison_q ? CauseHwError : CauseNone;
    status_d.scalar_valid = scalar_valid_q;
    status_d.scalar       = scalar_result_q;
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
  initial begin
    assert (Cfg == NcvCfg)
    else $fatal(1, "ncv_perm supports the default configuration only");
  end

  supported_op_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    accept |-> perm_op_e'(uop_i.uop.op) inside {PermSlideup, PermSlidedown, PermSlide1up,
        PermSlide1down, PermFslide1up, PermFslide1down, PermMvXS, PermMvSX, PermFmvFS,
        PermFmvSF, PermRedsum, PermRedand, PermRedor, PermRedxor, PermRedminu, PermRedmin,
        PermRedmaxu, PermRedmax, PermWredsumu, PermWredsum, PermMand, PermMnand, PermMandn,
        PermMxor, PermMor, PermMnor, PermMorn, PermMxnor, PermCpop, PermFirst, PermMsbf, PermMsif,
        PermMsof, PermIota, PermId, PermRgather, PermRgatherei16, PermCompress}
  );

  write_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_push |-> wr_space);

  wr_stable_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    wr_valid_o && !wr_ready_i && !abort |=> wr_valid_o && $stable(
      wr_o
  ));
`endif

endmodule

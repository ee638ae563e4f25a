// ============================================================================
// ncv_perm_gather.sv
// Register gather and compress, one element per cycle
// ============================================================================

module ncv_perm_gather
  import ncv_pkg::*;
  import ncv_perm_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic active_i,

    // Instruction, stable while active
    input perm_op_e                     op_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input perm_instr_t                  instr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input beat_idx_t                    last_beat_i,
    input logic        [      Vlen-1:0] mask_i,
    input logic        [2*NumLanes-1:0] mask_poison_i,

    // Source reads of vrgather
    output logic                     job_valid_o,
    input  logic                     job_ready_i,
    output preg_t     [MaxGroup-1:0] job_preg_o,
    output beat_idx_t                job_beat_o,

    // Port A returns sources and old beats, port B indices or old beats
    input  logic        src_valid_i,
    output logic        src_ready_o,
    input  vrf_rd_rsp_t src_i,
    input  logic        aux_valid_i,
    output logic        aux_ready_o,
    input  vrf_rd_rsp_t aux_i,

    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output vrf_wr_req_t wr_o,

    output logic done_o,
    output logic poison_o
);

  localparam int unsigned LaneBytes = LaneBits / 8;
  localparam int unsigned OffsetW = $clog2(BeatBytes);
  localparam int unsigned PosW = $clog2(MaxBeatElems);
  localparam int unsigned InfoDepth = 8;
  localparam int unsigned ChunkBytes = Lanes * LaneBits / 8;

  typedef enum logic [1:0] {
    KindRead,
    KindZero,
    KindKeep
  } kind_e;

  typedef struct packed {
    kind_e              kind;
    logic [PosW-1:0]    pos;
    logic [OffsetW-1:0] offset;
    logic               beat_end;
  } info_t;

  logic is_compress;
  logic is_ei16;
  eew_e index_eew;
  logic [3:0] sew_bytes;
  logic [2:0] elems_log;
  logic [PosW-1:0] slot_mask;

  assign is_compress = (op_i == PermCompress);
  assign is_ei16     = (op_i == PermRgatherei16);
  assign index_eew   = is_ei16 ? Ew16 : instr_i.sew;
  assign sew_bytes   = eew_bytes(instr_i.sew);
  assign elems_log   = 3'd5 - 3'(instr_i.sew);
  assign slot_mask   = PosW'((32 >> instr_i.sew) - 1);

  // Body elements of a destination beat, clipped to vstart and vl
  function automatic logic beat_has_body(beat_idx_t beat, eew_e sew, vl_t vl, elem_idx_t vstart);
    vl_t lo = vl_t'(beat) << (3'd5 - 3'(sew));
    vl_t hi = lo + (vl_t'(32) >> sew);
    return (lo < vl) && (hi > vl_t'(vstart));
  endfunction

  // --------------------------------------------------------------------------
  // Gather issue
  // --------------------------------------------------------------------------

  logic            started_q;
  logic            issue_done_q;
  beat_idx_t       issue_beat_q;
  logic            issue_old_q;
  vl_t             issue_elem_q;
  logic            index_poison_q;

  vl_t             beat_lo;
  vl_t             beat_hi;
  vl_t             body_lo;
  vl_t             body_hi;
  logic            has_body;
  xlen_t           index;
  logic            index_poison;
  logic            in_range;
  logic            active;
  logic      [9:0] src_byte;
  logic            index_beat_end;
  logic            need_read;
  logic            info_space;
  logic            info_push;
  info_t           info_in;
  logic            elem_step;
  logic            old_step;
  logic            gather_run;

  assign gather_run = active_i && started_q && !is_compress && !issue_done_q;

  always_comb begin
    beat_lo  = vl_t'(issue_beat_q) << elems_log;
    beat_hi  = beat_lo + (vl_t'(32) >> instr_i.sew) - vl_t'(1);
    body_lo  = (beat_lo > vl_t'(instr_i.vstart)) ? beat_lo : vl_t'(instr_i.vstart);
    body_hi  = (beat_hi < instr_i.vl - vl_t'(1)) ? beat_hi : instr_i.vl - vl_t'(1);
    has_body = beat_has_body(issue_beat_q, instr_i.sew, instr_i.vl, instr_i.vstart);
  end

  // Index of the current element from the index beat at the head of port B
  always_comb begin
    automatic logic [OffsetW-1:0] index_offset = OffsetW'(issue_elem_q << index_eew);
    automatic logic [Xlen-1:0]    shifted = Xlen'(aux_i.data >> {index_offset, 3'b000});
    unique case (index_eew)
      Ew8:     index = xlen_t'(shifted[7:0]);
      Ew16:    index = xlen_t'(shifted[15:0]);
      Ew32:    index = xlen_t'(shifted[31:0]);
      default: index = shifted[63:0];
    endcase
    index_poison = aux_i.poison[index_offset[OffsetW-1:3]];
    if (instr_i.use_scalar) begin
      index        = instr_i.scalar;
      index_poison = 1'b0;
    end
    index_beat_end = (OffsetW'((issue_elem_q + vl_t'(1)) << index_eew) == '0) ||
                     (issue_elem_q == instr_i.vl - vl_t'(1));
  end

  assign in_range  = index < xlen_t'(instr_i.vlmax);
  assign active    = !instr_i.masked || mask_i[issue_elem_q[ElemW-1:0]];
  assign src_byte  = 10'(index[8:0]) << instr_i.sew;
  assign need_read = active && in_range;

  always_comb begin
    info_in.kind     = !active ? KindKeep : (in_range ? KindRead : KindZero);
    info_in.pos      = PosW'(issue_elem_q) & slot_mask;
    info_in.offset   = src_byte[OffsetW-1:0];
    info_in.beat_end = (issue_elem_q == body_hi);
  end

  // A beat starts with the read of its old value, then its body elements
  logic index_ready;

  assign index_ready = instr_i.use_scalar || aux_valid_i;
  assign old_step = gather_run && issue_old_q && (!instr_i.vd_read || job_ready_i);
  assign elem_step   = gather_run && !issue_old_q && index_ready && info_space &&
                       (!need_read || job_ready_i);
  assign info_push = elem_step;

  always_comb begin
    job_valid_o = 1'b0;
    job_preg_o  = instr_i.vs2_preg;
    job_beat_o  = beat_idx_t'(src_byte >> OffsetW);
    if (gather_run && issue_old_q && instr_i.vd_read) begin
      job_valid_o = 1'b1;
      job_preg_o  = instr_i.vd_old_preg;
      job_beat_o  = issue_beat_q;
    end else if (gather_run && !issue_old_q && index_ready && info_space && need_read) begin
      job_valid_o = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q      <= 1'b0;
      issue_done_q   <= 1'b0;
      issue_beat_q   <= '0;
      issue_old_q    <= 1'b1;
      issue_elem_q   <= '0;
      index_poison_q <= 1'b0;
    end else if (abort_i || !active_i) begin
      started_q      <= 1'b0;
      issue_done_q   <= 1'b0;
      issue_beat_q   <= '0;
      issue_old_q    <= 1'b1;
      issue_elem_q   <= '0;
      index_poison_q <= 1'b0;
    end else if (!started_q) begin
      started_q <= 1'b1;
    end else begin
      if (old_step && has_body) begin
        issue_old_q  <= 1'b0;
        issue_elem_q <= body_lo;
      end else if (old_step || (elem_step && (issue_elem_q == body_hi))) begin
        issue_old_q  <= 1'b1;
        issue_beat_q <= issue_beat_q + 1'b1;
        if (issue_beat_q == last_beat_i) begin
          issue_done_q <= 1'b1;
        end
      end else if (elem_step) begin
        issue_elem_q <= issue_elem_q + vl_t'(1);
      end

      if (elem_step) begin
        index_poison_q <= index_poison_q || (active && index_poison) ||
                          (instr_i.masked && mask_poison_i[issue_elem_q[ElemW-1:6]]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Element queue
  // --------------------------------------------------------------------------

  logic                            info_valid;
  logic                            info_pop;
  info_t                           info_out;
  logic  [$clog2(InfoDepth+1)-1:0] info_count;

  ncv_fifo #(
      .Depth(InfoDepth),
      .T    (info_t)
  ) u_info_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (abort_i || !active_i),
      .push_valid_i(info_push),
      .push_ready_o(info_space),
      .push_data_i (info_in),
      .pop_valid_o (info_valid),
      .pop_ready_i (info_pop),
      .pop_data_o  (info_out),
      .count_o     (info_count)
  );

  // --------------------------------------------------------------------------
  // Element placement
  // --------------------------------------------------------------------------

  beat_t                             asm_q;
  logic      [   BeatBytes-1:0]      asm_poison_q;
  logic                              loaded_q;
  beat_idx_t                         out_beat_q;
  logic                              out_done_q;
  logic                              out_poison_q;

  // Source element bytes lined up at their destination position. The
  // pattern repeats with the element size, so a narrower crossbar is
  // copied across the beat.
  logic      [  ChunkBytes-1:0][5:0] xbar_index;
  logic      [8*ChunkBytes-1:0]      xbar_chunk;
  logic      [  ChunkBytes-1:0]      xbar_chunk_poison;
  beat_t                             xbar_data;
  logic      [   BeatBytes-1:0]      xbar_poison;
  logic      [     OffsetW-1:0]      place_offset;
  logic      [        PosW-1:0]      place_pos;

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < ChunkBytes; byte_idx++) begin
      automatic logic [OffsetW-1:0] byte_in_elem = OffsetW'(byte_idx) & OffsetW'(sew_bytes - 4'd1);
      xbar_index[byte_idx] = {1'b0, place_offset | byte_in_elem};
    end
  end

  ncv_perm_xbar #(
      .OutBytes(ChunkBytes)
  ) u_xbar (
      .low_i        (src_i.data),
      .low_poison_i (src_i.poison),
      .high_i       ('0),
      .high_poison_i('0),
      .index_i      (xbar_index),
      .zero_i       ('0),
      .data_o       (xbar_chunk),
      .poison_o     (xbar_chunk_poison)
  );

  assign xbar_data   = {(BeatBytes / ChunkBytes) {xbar_chunk}};
  assign xbar_poison = {(BeatBytes / ChunkBytes) {xbar_chunk_poison}};

  // Base of a destination beat: the old value, with ones in an agnostic tail
  beat_t                      old_beat;
  lane_mask_t                 old_lane_poison;
  beat_t                      background;
  logic       [BeatBytes-1:0] background_poison;
  vl_t                        out_lo;

  assign out_lo = vl_t'(out_beat_q) << elems_log;

  always_comb begin
    old_beat        = is_compress ? aux_i.data : src_i.data;
    old_lane_poison = is_compress ? aux_i.poison : src_i.poison;
    if (!instr_i.vd_read) begin
      old_beat        = '1;
      old_lane_poison = '0;
    end
  end

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < BeatBytes; byte_idx++) begin
      automatic vl_t  elem = out_lo + (vl_t'(byte_idx) >> instr_i.sew);
      automatic logic keep_old = (elem < instr_i.vl) || !instr_i.vta;
      background[8*byte_idx+:8]   = keep_old ? old_beat[8*byte_idx+:8] : 8'hff;
      background_poison[byte_idx] = keep_old && old_lane_poison[byte_idx/LaneBytes];
    end
  end

  // --------------------------------------------------------------------------
  // Compress
  // --------------------------------------------------------------------------

  // Source element j walks 0 .. vl-1 on port A. Selected elements fill the
  // destination beat by beat, and beats from the partial one on take the
  // tail policy. Port B returns every old destination beat in order.
  vl_t                   pick_q;
  vl_t                   packed_q;
  logic                  packing_q;
  logic  [  OffsetW-1:0] compress_offset;
  logic  [     PosW-1:0] compress_pos;
  beat_t                 compress_data;
  logic  [BeatBytes-1:0] compress_poison;
  logic                  compress_run;
  logic                  selected;
  logic                  beat_full;
  logic                  pick_step;
  logic                  tail_step;
  logic                  src_beat_end;

  assign compress_run = active_i && started_q && is_compress && !out_done_q;
  assign compress_offset = OffsetW'(pick_q << instr_i.sew);
  assign compress_pos = PosW'(packed_q) & slot_mask;
  assign selected = mask_i[pick_q[ElemW-1:0]];
  assign beat_full = (PosW'(packed_q + vl_t'(1)) & slot_mask) == '0;
  assign src_beat_end    = (OffsetW'((pick_q + vl_t'(1)) << instr_i.sew) == '0) ||
                           (pick_q == instr_i.vl - vl_t'(1));

  assign pick_step = compress_run && packing_q && src_valid_i &&
                     (!(selected && beat_full) || (wr_ready_i && aux_valid_i));
  assign tail_step = compress_run && !packing_q && aux_valid_i && wr_ready_i;

  always_comb begin
    automatic vl_t packed_in_beat = (packed_q > out_lo) ? packed_q - out_lo : '0;
    compress_data   = asm_q;
    compress_poison = asm_poison_q;
    for (int unsigned byte_idx = 0; byte_idx < BeatBytes; byte_idx++) begin
      automatic vl_t slot = vl_t'(byte_idx) >> instr_i.sew;
      if (packing_q) begin
        if (selected && (PosW'(byte_idx >> instr_i.sew) == compress_pos)) begin
          compress_data[8*byte_idx+:8] = xbar_data[8*byte_idx+:8];
          compress_poison[byte_idx]    = xbar_poison[byte_idx];
        end
      end else if (slot >= packed_in_beat) begin
        compress_data[8*byte_idx+:8] = instr_i.vta ? 8'hff : aux_i.data[8*byte_idx+:8];
        compress_poison[byte_idx]    = !instr_i.vta && aux_i.poison[byte_idx/LaneBytes];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Gather response
  // --------------------------------------------------------------------------

  logic                  out_has_body;
  beat_t                 base_data;
  logic  [BeatBytes-1:0] base_poison;
  beat_t                 merged_data;
  logic  [BeatBytes-1:0] merged_poison;
  logic  [BeatBytes-1:0] elem_bytes;
  logic                  gather_out;
  logic                  load_step;
  logic                  empty_step;
  logic                  place_step;
  logic                  gather_write;

  assign gather_out   = active_i && started_q && !is_compress && !out_done_q;
  assign out_has_body = beat_has_body(out_beat_q, instr_i.sew, instr_i.vl, instr_i.vstart);
  assign base_data    = loaded_q ? asm_q : background;
  assign base_poison  = loaded_q ? asm_poison_q : background_poison;
  assign place_offset = is_compress ? compress_offset : info_out.offset;
  assign place_pos    = is_compress ? compress_pos : info_out.pos;

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < BeatBytes; byte_idx++) begin
      elem_bytes[byte_idx] = (PosW'(byte_idx >> instr_i.sew) == place_pos);
    end
  end

  // Old beat first when the old value is needed, then one element per cycle
  assign load_step  = gather_out && instr_i.vd_read && !loaded_q && src_valid_i &&
                      (out_has_body || wr_ready_i);
  assign empty_step = gather_out && !instr_i.vd_read && !out_has_body && wr_ready_i;
  assign place_step = gather_out && out_has_body && (loaded_q || !instr_i.vd_read) && info_valid &&
                      ((info_out.kind != KindRead) || src_valid_i) &&
                      (!info_out.beat_end || wr_ready_i);
  assign gather_write = (load_step && !out_has_body) || empty_step ||
                        (place_step && info_out.beat_end);
  assign info_pop = place_step;

  always_comb begin
    merged_data   = base_data;
    merged_poison = base_poison;
    for (int unsigned byte_idx = 0; byte_idx < BeatBytes; byte_idx++) begin
      if (place_step && elem_bytes[byte_idx]) begin
        unique case (info_out.kind)
          KindRead: begin
            merged_data[8*byte_idx+:8] = xbar_data[8*byte_idx+:8];
            merged_poison[byte_idx]    = xbar_poison[byte_idx];
          end
          KindZero: begin
            merged_data[8*byte_idx+:8] = 8'h00;
            merged_poison[byte_idx]    = 1'b0;
          end
          default: begin
            if (instr_i.vma) begin
              merged_data[8*byte_idx+:8] = 8'hff;
              merged_poison[byte_idx]    = 1'b0;
            end
          end
        endcase
      end
    end
    if (is_compress) begin
      merged_data   = compress_data;
      merged_poison = compress_poison;
    end
  end

  // --------------------------------------------------------------------------
  // Output state
  // --------------------------------------------------------------------------

  logic compress_write;

  assign compress_write = (pick_step && selected && beat_full) || tail_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_q        <= '0;
      asm_poison_q <= '0;
      loaded_q     <= 1'b0;
      out_beat_q   <= '0;
      out_done_q   <= 1'b0;
      out_poison_q <= 1'b0;
      pick_q       <= '0;
      packed_q     <= '0;
      packing_q    <= 1'b1;
    end else if (abort_i || !active_i) begin
      loaded_q     <= 1'b0;
      out_beat_q   <= '0;
      out_done_q   <= 1'b0;
      out_poison_q <= 1'b0;
      pick_q       <= '0;
      packed_q     <= '0;
      packing_q    <= 1'b1;
    end else if (is_compress) begin
      if (pick_step) begin
        asm_q <= compress_data;
        asm_poison_q <= compress_poison;
        out_poison_q <= out_poison_q || mask_poison_i[pick_q[ElemW-1:6]] ||
                        (selected && (|(compress_poison & elem_bytes)));
        pick_q <= pick_q + vl_t'(1);
        if (selected) begin
          packed_q <= packed_q + vl_t'(1);
        end
        if (selected && beat_full) begin
          out_beat_q <= out_beat_q + 1'b1;
        end
        if (pick_q == instr_i.vl - vl_t'(1)) begin
          packing_q <= 1'b0;
          if (selected && beat_full && (out_beat_q == last_beat_i)) begin
            out_done_q <= 1'b1;
          end
        end
      end else if (tail_step) begin
        out_poison_q <= out_poison_q || (|compress_poison);
        out_beat_q   <= out_beat_q + 1'b1;
        if (out_beat_q == last_beat_i) begin
          out_done_q <= 1'b1;
        end
      end
    end else if (gather_write) begin
      loaded_q     <= 1'b0;
      out_poison_q <= out_poison_q || (|merged_poison);
      out_beat_q   <= out_beat_q + 1'b1;
      if (out_beat_q == last_beat_i) begin
        out_done_q <= 1'b1;
      end
    end else if (load_step || place_step) begin
      asm_q        <= merged_data;
      asm_poison_q <= merged_poison;
      loaded_q     <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------

  assign src_ready_o = is_compress ? (pick_step && src_beat_end) :
                       (load_step || (place_step && (info_out.kind == KindRead)));
  assign aux_ready_o = is_compress ? compress_write :
                       (elem_step && !instr_i.use_scalar && index_beat_end);

  always_comb begin
    wr_valid_o  = is_compress ? compress_write : gather_write;
    wr_o.preg   = instr_i.vd_preg[out_beat_q[BeatIdxW-1:1]];
    wr_o.beat   = out_beat_q[0];
    wr_o.data   = merged_data;
    wr_o.rob_id = instr_i.rob_id;
    wr_o.last   = (out_beat_q == last_beat_i);
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      wr_o.poison[lane] = |merged_poison[lane*LaneBytes+:LaneBytes];
    end
  end

  assign done_o   = out_done_q && (is_compress || issue_done_q);
  assign poison_o = out_poison_q || index_poison_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  write_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> wr_ready_i);

  compress_vstart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active_i && is_compress |-> instr_i.vstart == '0);

  queue_drained_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> info_count == '0);

  job_stable_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    job_valid_o && !job_ready_i && !abort_i |=> job_valid_o && $stable(
      job_preg_o
  ) && $stable(
      job_beat_o
  ));
`endif

endmodule

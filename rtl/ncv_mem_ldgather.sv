// ============================================================================
// ncv_mem_ldgather.sv
// Strided, gather and segment load beat assembly
// ============================================================================

module ncv_mem_ldgather
  import ncv_pkg::*;
  import ncv_mem_pkg::*;
#(
    parameter  ncv_cfg_t    Cfg  = NcvCfg,
    localparam int unsigned Rows = Cfg.load_beats,
    localparam int unsigned RowW = $clog2(Rows)
) (
    input logic clk_i,
    input logic rst_ni,

    // Head load of the read-out
    input logic                     active_i,
    input logic                     restart_i,
    input logic                     indexed_i,
    input logic                     unit_i,
    input logic      [         2:0] nf_i,
    input logic                     gather_bank_i,
    input eew_e                     eew_i,
    input vl_t                      vl_i,
    input elem_idx_t                vstart_i,
    input logic                     masked_i,
    input logic      [    Vlen-1:0] mask_i,
    input logic      [         4:0] base_offset_i,
    input logic      [         6:0] stride_low_i,
    input logic                     stride_small_i,
    input logic      [    RowW-1:0] first_row_i,
    input logic                     last_seen_i,
    input logic      [         6:0] rows_alloc_i,
    input logic                     fault_valid_i,
    input vl_t                      fault_elem_i,
    input logic      [BeatIdxW-1:0] k_i,
    input logic      [         2:0] field_i,
    input logic                     take_i,

    input logic [Rows-1:0] row_pend_i,
    input logic [Rows-1:0] row_fill_i,
    input logic [Rows-1:0] row_err_i,
    input logic [Rows-1:0] row_skip_i,

    // Gather pieces taken from the channel
    input logic                 record_valid_i,
    input logic                 record_bank_i,
    input elem_idx_t            record_elem_i,
    input logic      [     1:0] record_piece_i,
    input logic      [RowW-1:0] record_row_i,
    input logic      [     4:0] record_offset_i,
    input logic      [     1:0] record_clear_i,

    output logic                      buf_rd_en_o,
    output logic [RowW-1:0]           buf_rd_row_o,
    input  logic [     1:0][BufW-1:0] buf_rd_data_i,

    // Assembled beat k
    output logic             ready_o,
    output beat_t            data_o,
    output byte_mask_t       poison_o,
    output byte_mask_t       err_o,
    output logic       [6:0] passed_o,
    output logic             owed_o,
    output ld_fault_t        fault_o,

    output ras_event_t event_o
);

  localparam int unsigned MaxFields = 8;

  // ==========================================================================
  // Element walk
  // ==========================================================================

  logic                                       started_q;
  vl_t                                        elem_q;
  logic        [     2:0]                     field_q;
  logic        [     6:0]                     row_q;
  logic        [     4:0]                     pos_q;
  logic                                       second_q;
  logic        [RowW-1:0]                     last_row_q;
  vl_t                                        beat_end;
  vl_t                                        window_end;
  logic                                       in_beat;
  logic                                       in_window;
  logic        [     5:0]                     elem_byte;
  logic                                       elem_on;
  logic                                       past_fault;
  logic        [     6:0]                     seg_bytes;
  logic        [     3:0]                     elem_bytes_n;
  logic signed [     8:0]                     stride;
  logic                                       stride_small;
  logic        [     4:0]                     seg_start;
  logic        [     6:0]                     field_pos;
  logic        [     1:0]                     piece;
  logic                                       spans;
  logic        [     1:0]                     last_piece;
  logic signed [     8:0]                     after;
  logic                                       stay;
  logic        [RowW-1:0]                     row0;
  logic        [RowW-1:0]                     row1;
  logic        [     4:0]                     pos;
  logic                                       need0;
  logic                                       need1;
  logic                                       use0;
  logic                                       use1;
  logic                                       ready0;
  logic                                       ready1;
  logic                                       fire;
  logic                                       field_done;
  logic                                       seg_done;
  logic        [     6:0]                     rows_need;
  logic                                       rows_ok;
  logic        [RowW-1:0]                     pass_base;
  logic        [     2:0]                     pass_rows;
  logic        [     2:0]                     pass_quiet;
  logic                                       rows_quiet;
  logic                                       final_elem;
  logic                                       g1_valid_q;
  vl_t                                        elem_d;

  // Gather element lookup
  logic        [     2:0]                     idx_valid;
  logic        [     2:0][RowW-1:0]           idx_rows;
  logic        [     4:0]                     idx_offset;
  logic        [RowW-1:0]                     idx_row_a;
  logic        [RowW-1:0]                     idx_row_b;
  logic                                       idx_b_valid;
  logic                                       idx_two_step;
  logic                                       idx_recorded;
  logic        [RowW-1:0]                     idx_row;
  logic        [RowW-1:0]                     idx_passed;

  logic        [     1:0][     2:0]           lookup_valid;
  logic        [     1:0][     2:0][RowW-1:0] lookup_rows;
  logic        [     1:0][     4:0]           lookup_offset;
  elem_idx_t                                  lookup_elem;
  logic                                       advanced_q;

  ncv_mem_ldindex #(
      .Cfg(Cfg)
  ) u_index (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .record_valid_i (record_valid_i),
      .record_bank_i  (record_bank_i),
      .record_elem_i  (record_elem_i),
      .record_piece_i (record_piece_i),
      .record_row_i   (record_row_i),
      .record_offset_i(record_offset_i),
      .clear_i        (record_clear_i),
      .lookup_bank_i  (gather_bank_i),
      .lookup_elem_i  (lookup_elem),
      .valid_o        (lookup_valid),
      .row_o          (lookup_rows),
      .offset_o       (lookup_offset)
  );

  // The table is read for the walk's element and the next, both from
  // registers, and the entry is chosen by whether the walk stepped in the
  // cycle of the read. The step comes late from the row fill state and
  // would otherwise reach the read address and the recorded flags.
  assign lookup_elem = started_q ? elem_idx_t'(elem_q) : vstart_i;
  assign idx_valid = lookup_valid[advanced_q];
  assign idx_rows = lookup_rows[advanced_q];
  assign idx_offset = lookup_offset[advanced_q];

  // Segment geometry. Every form walks segments of nf + 1 fields, a plain
  // access being a segment of one field. A unit-stride segment access is
  // walked as a stride of one segment.
  assign elem_bytes_n = 4'd1 << eew_i;
  assign seg_bytes = (7'(nf_i) + 7'd1) << eew_i;
  assign stride = unit_i ? 9'($signed({2'b00, seg_bytes})) : 9'($signed(stride_low_i));
  assign stride_small = unit_i || stride_small_i;

  // Field element of this step and the piece it starts in
  assign seg_start = indexed_i ? idx_offset : pos_q;
  assign field_pos = 7'(seg_start) + 7'(7'(field_q) << eew_i);
  assign piece = field_pos[6:5];
  assign spans = 6'(field_pos[4:0]) + 6'(elem_bytes_n) > 6'd32;

  // Step to the next segment. Every block change starts a new request, so
  // it also takes a new load row.
  assign last_piece = 2'((7'(seg_start) + seg_bytes - 7'd1) >> 5);
  assign after = 9'($signed({4'd0, seg_start})) - 9'($signed({2'd0, last_piece, 5'd0})) + stride;
  assign stay = stride_small && after >= 9'sd0 && after < 9'sd32;

  // An element that crosses into a block read into a row not next to its
  // first row takes a second step, because the two rows may sit in one
  // buffer bank.
  assign idx_row_a = idx_rows[piece];
  assign idx_row_b = (piece == 2'd0) ? idx_rows[1] : idx_rows[2];
  assign idx_b_valid = (piece == 2'd0) ? idx_valid[1] : (piece == 2'd1) && idx_valid[2];
  assign idx_two_step = spans && idx_row_b != idx_row_a + RowW'(1);
  assign idx_recorded = idx_valid[0] && piece != 2'd3 && idx_valid[piece] && (!spans || idx_b_valid);
  assign idx_row = (spans || second_q) ? idx_row_b : idx_row_a;
  assign idx_passed = idx_row - last_row_q;

  // The walk runs up to one beat ahead of the read-out, so elements of
  // beat k+1 fire while beat k drains and is taken
  assign beat_end = (vl_t'({k_i, 5'd0}) + vl_t'(BeatBytes)) >> eew_i;
  assign window_end = (vl_t'({k_i, 5'd0}) + vl_t'(2 * BeatBytes)) >> eew_i;
  assign in_beat = started_q && elem_q < vl_i && elem_q < beat_end;
  assign in_window = started_q && elem_q < vl_i && elem_q < window_end;
  assign elem_byte = 6'(elem_q << eew_i);
  assign past_fault = fault_valid_i && elem_q >= fault_elem_i;
  assign elem_on = (!masked_i || mask_i[elem_q[ElemW-1:0]]) && !past_fault;

  // Rows and buffer halves of this step
  always_comb begin
    row0  = first_row_i + RowW'(row_q) + RowW'(piece);
    pos   = field_pos[4:0];
    need0 = 1'b1;
    need1 = spans;
    use0  = 1'b1;
    use1  = 1'b1;
    if (indexed_i && second_q) begin
      row0  = idx_row_b - RowW'(1);
      need0 = 1'b0;
      need1 = 1'b1;
      use0  = 1'b0;
    end else if (indexed_i) begin
      row0  = idx_row_a;
      need1 = spans && !idx_two_step;
      use1  = !idx_two_step;
    end
    row1 = row0 + RowW'(1);
  end

  // Gather rows are always requested, so a gather step waits for the fill
  // alone
  assign ready0 = row_fill_i[row0] || (!indexed_i && last_seen_i && !row_pend_i[row0]);
  assign ready1 = row_fill_i[row1] || (!indexed_i && last_seen_i && !row_pend_i[row1]);
  // Passed rows go back to the ring, so the walk never passes a row that
  // is not taken. An inactive segment, masked off or at or past the fault,
  // is passed in one step, so it waits for the row of its last piece.
  assign rows_need = elem_on ? 7'(piece) + 7'(spans) : 7'(last_piece);
  assign rows_ok = indexed_i || 7'(rows_alloc_i - row_q) > rows_need;

  // An inactive segment passes its rows unread, and each must first be
  // quiet, with no read outstanding or still to come. That holds once the
  // row is filled, or once nothing is pending on it and its request was a
  // skip, the load's last request is in, or the segment lies at or past
  // the fault, behind which the address unit sends no read. The body of a
  // burst with a poisoned mask bit follows its fault note, but an active
  // element below the fault waits for that body first. A row taken but not
  // yet requested can still get a read from a burst parked on a TLB miss.
  // The step passes the rows below its last piece, and that one too unless
  // the next segment starts in it.
  assign pass_base = first_row_i + RowW'(row_q);

  always_comb begin
    for (int unsigned i = 0; i < 3; i++) begin
      pass_rows[i] = 7'(i) < 7'(last_piece) + 7'(final_elem || !stay);
      pass_quiet[i] = row_fill_i[pass_base+RowW'(i)]
                      || (!row_pend_i[pass_base+RowW'(i)]
                          && (row_skip_i[pass_base+RowW'(i)] || last_seen_i || past_fault));
    end
  end

  assign rows_quiet = &(pass_quiet | ~pass_rows);
  assign fire = active_i && in_window && rows_ok
                && (elem_on ? ((!indexed_i || idx_recorded) && (!need0 || ready0) && (!need1 || ready1))
                            : (indexed_i || rows_quiet));

  // An inactive segment is passed in one step
  assign field_done = fire && (!indexed_i || !elem_on || !idx_two_step || second_q);
  assign seg_done = field_done && (field_q == nf_i || !elem_on);
  assign final_elem = elem_q + vl_t'(1) == vl_i;

  assign buf_rd_en_o = fire && elem_on;
  assign buf_rd_row_o = row0;

  always_comb begin
    elem_d = elem_q;
    if (!started_q) begin
      elem_d = vl_t'(vstart_i);
    end else if (seg_done) begin
      elem_d = elem_q + vl_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advanced_q <= 1'b0;
    end else begin
      advanced_q <= started_q && fire && seg_done && !restart_i;
    end
  end

  // A gather passes the rows below the last one it read, which later
  // segments may still share. The other forms pass the rows of a segment
  // once its last field is read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= 1'b0;
      elem_q     <= '0;
      field_q    <= '0;
      row_q      <= '0;
      pos_q      <= '0;
      second_q   <= 1'b0;
      last_row_q <= '0;
    end else if (restart_i) begin
      started_q <= 1'b0;
      row_q     <= '0;
      second_q  <= 1'b0;
    end else if (active_i && !started_q) begin
      started_q  <= 1'b1;
      elem_q     <= elem_d;
      field_q    <= '0;
      row_q      <= '0;
      pos_q      <= walk_pos(base_offset_i, vstart_i[4:0], 5'(stride));
      second_q   <= 1'b0;
      last_row_q <= first_row_i;
    end else if (fire) begin
      elem_q   <= elem_d;
      second_q <= indexed_i && !field_done;
      if (seg_done) begin
        field_q <= '0;
      end else if (field_done) begin
        field_q <= field_q + 3'd1;
      end
      if (indexed_i && elem_on) begin
        row_q      <= row_q + 7'(idx_passed);
        last_row_q <= idx_row;
      end
      // The last segment closes its rows, so the count reaches every row
      // of the load
      if (!indexed_i && seg_done) begin
        row_q <= row_q + 7'(last_piece) + 7'(final_elem || !stay);
        pos_q <= pos_q + 5'(stride);
      end
    end
  end

  // Row counts are kept modulo 128. A strided load can take more rows than
  // the ring holds, but never has more than 64 of them allocated at once.
  // The count is cleared on a restart, because the read-out frees passed
  // rows in every cycle and the next load starts from none.
  assign passed_o = row_q;

  // Rows taken and not passed, with a read outstanding. A gather passes
  // only the rows it reads, so past its fault it leaves rows whose reads
  // were sent ahead of the fault, and the load's last beat waits for them.
  // The flag is registered to keep the row state off the read-out select.
  // Its lag of one cycle hides no read, because no read of the load is sent
  // once its last request is in, a read sent just before leaves an element
  // to wait for, and a new head does not take its last beat at once.
  logic [Rows-1:0] open_span;
  logic [Rows-1:0] open_rows;
  logic            owed_q;

  assign open_span = {Rows{1'b1}} >> (7'(Rows) - 7'(rows_alloc_i - row_q));
  assign open_rows = (open_span << pass_base) | (open_span >> (7'(Rows) - 7'(pass_base)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= 1'b0;
    end else begin
      owed_q <= restart_i || !started_q || |(open_rows & row_pend_i);
    end
  end

  assign owed_o = owed_q;

  // ==========================================================================
  // Element extract
  // ==========================================================================

  typedef struct packed {
    logic            on;
    logic            odd;
    logic [2:0]      field;
    vl_t             elem;
    logic            use0;
    logic            use1;
    logic [4:0]      pos;
    logic [4:0]      dest;
    logic            low_bank;
    logic            err0;
    logic            err1;
    logic [RowW-1:0] row0;
  } g1_t;

  g1_t g1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_valid_q <= 1'b0;
    end else begin
      g1_valid_q <= fire && !restart_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      g1_q <= '{
          on: elem_on,
          odd: elem_byte[5],
          field: field_q,
          elem: elem_q,
          use0: use0,
          use1: use1,
          pos: pos,
          dest: elem_byte[4:0],
          low_bank: row0[0],
          err0: need0 && row_err_i[row0],
          err1: need1 && row_err_i[row1],
          row0: row0
      };
    end
  end

  // Beat k is complete once its last element has left the extract stage
  assign ready_o = started_q && !in_beat && !(g1_valid_q && g1_q.odd == k_i[0]);

  logic [1:0][    BufW-1:0] code;
  logic [1:0][BeatBits-1:0] word_data;
  logic [1:0][NumLanes-1:0] word_ce;
  logic [1:0][NumLanes-1:0] word_ue;

  assign code[0] = buf_rd_data_i[g1_q.low_bank];
  assign code[1] = buf_rd_data_i[!g1_q.low_bank];

  for (genvar r = 0; r < 2; r++) begin : gen_row
    for (genvar w = 0; w < NumLanes; w++) begin : gen_word
      logic corrected;
      logic uncorrectable;
      logic poison;

      ncv_secded_dec u_dec (
          .code_i         (code[r][CodeW*w+:CodeW]),
          .data_o         (word_data[r][64*w+:64]),
          .corrected_o    (corrected),
          .uncorrectable_o(uncorrectable),
          .poison_o       (poison)
      );

      assign word_ce[r][w] = corrected;
      assign word_ue[r][w] = uncorrectable || poison;
    end
  end

  // Element bytes from the row pair, placed at the element's own bytes of
  // the destination beat
  logic       [ 2*BeatBits-1:0]                pair_data;
  logic       [2*BeatBytes-1:0]                pair_poison;
  logic       [2*BeatBytes-1:0]                pair_err;
  logic       [           63:0]                elem_data;
  logic       [            7:0]                elem_poison;
  logic       [            7:0]                elem_err;
  logic       [            7:0]                elem_bytes;
  logic       [            7:0]                elem_write;
  beat_t      [            1:0][MaxFields-1:0] data_q;
  byte_mask_t [            1:0][MaxFields-1:0] poison_q;
  byte_mask_t [            1:0][MaxFields-1:0] err_q;

  always_comb begin
    pair_data = {word_data[1], word_data[0]};
    for (int unsigned x = 0; x < 2 * BeatBytes; x++) begin
      pair_poison[x] = (x < BeatBytes) ? word_ue[0][x/8] : word_ue[1][(x-BeatBytes)/8];
      pair_err[x]    = (x < BeatBytes) ? g1_q.err0 : g1_q.err1;
    end
    elem_data   = 64'(pair_data >> {g1_q.pos, 3'd0});
    elem_poison = 8'(pair_poison >> g1_q.pos);
    elem_err    = 8'(pair_err >> g1_q.pos);
    elem_bytes  = 8'((9'd1 << (9'd1 << eew_i)) - 9'd1);
    for (int unsigned j = 0; j < 8; j++) begin
      elem_write[j] = elem_bytes[j]
                      && ((6'(g1_q.pos) + 6'(j) < 6'(BeatBytes)) ? g1_q.use0 : g1_q.use1);
    end
  end

  // Even and odd beats of every field
  for (genvar b = 0; b < 2; b++) begin : gen_beat
    for (genvar f = 0; f < MaxFields; f++) begin : gen_field
      always_ff @(posedge clk_i) begin
        if ((take_i && k_i[0] == 1'(b) && field_i == 3'(f)) || restart_i) begin
          data_q[b][f]   <= '0;
          poison_q[b][f] <= '0;
          err_q[b][f]    <= '0;
        end else if (g1_valid_q && g1_q.on && g1_q.odd == 1'(b) && g1_q.field == 3'(f)) begin
          for (int unsigned j = 0; j < 8; j++) begin
            if (elem_write[j]) begin
              data_q[b][f][8*(5'(g1_q.dest)+5'(j))+:8] <= elem_data[8*j+:8];
              poison_q[b][f][5'(g1_q.dest)+5'(j)]      <= elem_poison[j];
              err_q[b][f][5'(g1_q.dest)+5'(j)]         <= elem_err[j];
            end
          end
        end
      end
    end
  end

  assign data_o   = data_q[k_i[0]][field_i];
  assign poison_o = poison_q[k_i[0]][field_i];
  assign err_o    = err_q[k_i[0]][field_i];

  // A load buffer error in any field faults its segment. The walk meets
  // every segment below it first, so the first error is the lowest, and it
  // is known before the first field beat of its segment is taken.
  ld_fault_t fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else if (restart_i) begin
      fault_q <= '0;
    end else if (g1_valid_q && g1_q.on && |(elem_err & elem_write) && !fault_q.valid) begin
      fault_q <= '{valid: 1'b1, cause: CauseLoadAccess, elem: g1_q.elem};
    end
  end

  assign fault_o = fault_q;

  // ==========================================================================
  // Load buffer errors
  // ==========================================================================

  // Words read by one element, less those the element before read from the
  // same rows, so a word shared by neighbours is counted once
  logic       [     7:0] touch;
  logic       [     7:0] count_mask;
  logic       [     7:0] prev_touch_q;
  logic       [RowW-1:0] prev_row_q;
  logic                  prev_valid_q;
  logic       [     7:0] ce_mask;
  logic       [     7:0] ue_mask;
  ras_count_t            ce_count;
  ras_count_t            ue_count;

  always_comb begin
    for (int unsigned w = 0; w < 8; w++) begin
      touch[w] = 1'b0;
      for (int unsigned j = 0; j < 8; j++) begin
        if (elem_write[j] && ((6'(g1_q.pos) + 6'(j)) >> 3) == 6'(w)) begin
          touch[w] = 1'b1;
        end
      end
    end
    count_mask = (g1_valid_q && g1_q.on) ? touch : '0;
    if (prev_valid_q && prev_row_q == g1_q.row0) begin
      count_mask &= ~prev_touch_q;
    end else if (prev_valid_q && prev_row_q + RowW'(1) == g1_q.row0) begin
      count_mask[3:0] &= ~prev_touch_q[7:4];
    end
    ce_mask       = count_mask & {word_ce[1], word_ce[0]};
    ue_mask       = count_mask & {word_ue[1], word_ue[0]};
    ce_count      = ras_count_t'($countones(ce_mask));
    ue_count      = ras_count_t'($countones(ue_mask));

    // Uncorrectable words are logged, corrected ones go in the second class
    event_o       = '0;
    event_o.valid = ue_count != '0 || ce_count != '0;
    event_o.cls   = ue_count != '0 ? RasLdbUe : RasLdbCe;
    event_o.count = ue_count != '0 ? ue_count : ce_count;
    if (ue_count != '0) begin
      event_o.second_cls   = RasLdbCe;
      event_o.second_count = ce_count;
    end
    event_o.loc = RasLocW'({g1_q.row0, 2'd0});
    for (int w = 7; w >= 0; w--) begin
      if ((ue_count != '0) ? ue_mask[w] : ce_mask[w]) begin
        event_o.loc = RasLocW'({g1_q.row0 + RowW'(w / 4), 2'(w % 4)});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_touch_q <= '0;
      prev_row_q   <= '0;
    end else if (restart_i) begin
      prev_valid_q <= 1'b0;
    end else if (g1_valid_q && g1_q.on) begin
      prev_valid_q <= 1'b1;
      prev_touch_q <= touch;
      prev_row_q   <= g1_q.row0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_take_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> ready_o)
  else $error("strided beat taken before it was assembled");

  a_walk_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      g1_valid_q && g1_q.on && !restart_i |-> !(take_i && g1_q.odd == k_i[0]))
  else $error("element written into the beat being taken");

  a_walk_within_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q |-> 7'(rows_alloc_i - row_q) <= 7'(Rows))
  else $error("walk passed a row that is not taken");

  a_walk_idle_passes_none :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !started_q |-> row_q == '0)
  else $error("walk holds passed rows before it starts");

  a_walk_rows_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_i && started_q && !indexed_i && in_window && last_seen_i |-> rows_ok)
  else $error("strided walk waits for a row after the last request of its load");

  a_walk_rows_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q && !indexed_i && elem_q >= vl_i && last_seen_i |-> row_q == rows_alloc_i)
  else $error("strided walk and address unit disagree on the rows of a load");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

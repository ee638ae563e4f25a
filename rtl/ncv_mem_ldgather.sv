// ============================================================================
// ncv_mem_ldgather.sv
// Strided and gather load beat assembly
// ============================================================================

module ncv_mem_ldgather
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
  import ncv_mem_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Head load of the read-out
    input logic                     active_i,
    input logic                     restart_i,
    input logic                     indexed_i,
    input eew_e                     eew_i,
    input vl_t                      vl_i,
    input elem_idx_t                vstart_i,
    input logic                     masked_i,
    input logic      [    Vlen-1:0] mask_i,
    input logic      [         4:0] base_offset_i,
    input logic      [         6:0] stride_low_i,
    input logic                     stride_small_i,
    input logic      [  LdRowW-1:0] first_row_i,
    input logic                     last_seen_i,
    input logic      [         6:0] rows_alloc_i,
    input logic                     fault_valid_i,
    input vl_t                      fault_elem_i,
    input logic      [BeatIdxW-1:0] k_i,
    input logic                     take_i,

    input logic [LdRows-1:0] row_pend_i,
    input logic [LdRows-1:0] row_fill_i,
    input logic [LdRows-1:0] row_err_i,

    // Gather pieces taken from the channel
    input logic                   record_valid_i,
    input elem_idx_t              record_elem_i,
    input logic                   record_upper_i,
    input logic      [LdRowW-1:0] record_row_i,
    input logic      [       4:0] record_offset_i,
    input logic                   record_clear_i,

    output logic                        buf_rd_en_o,
    output logic [LdRowW-1:0]           buf_rd_row_o,
    input  logic [       1:0][BufW-1:0] buf_rd_data_i,

    // Assembled beat k
    output logic             ready_o,
    output beat_t            data_o,
    output byte_mask_t       poison_o,
    output byte_mask_t       err_o,
    output logic       [6:0] passed_o,

    output ras_event_t event_o
);

  // ==========================================================================
  // Element walk
  // ==========================================================================

  logic               started_q;
  vl_t                elem_q;
  logic  [       6:0] row_q;
  logic  [       4:0] pos_q;
  logic               second_q;
  logic  [LdRowW-1:0] last_row_q;
  vl_t                beat_end;
  logic               in_beat;
  logic               elem_on;
  walk_t              step;
  logic  [LdRowW-1:0] row0;
  logic  [LdRowW-1:0] row1;
  logic  [       4:0] pos;
  logic               need0;
  logic               need1;
  logic               use0;
  logic               use1;
  logic               ready0;
  logic               ready1;
  logic               fire;
  logic               advance;
  logic               rows_ok;
  logic               final_elem;
  logic               g1_valid_q;
  vl_t                elem_d;

  // Gather element lookup
  logic               idx_lower_valid;
  logic               idx_upper_valid;
  logic  [LdRowW-1:0] idx_lower_row;
  logic  [       4:0] idx_offset;
  logic  [LdRowW-1:0] idx_upper_row;
  logic               idx_split;
  logic               idx_two_step;
  logic               idx_recorded;
  logic  [LdRowW-1:0] idx_row;
  logic  [LdRowW-1:0] idx_passed;

  ncv_mem_ldindex u_index (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .record_valid_i (record_valid_i),
      .record_elem_i  (record_elem_i),
      .record_upper_i (record_upper_i),
      .record_row_i   (record_row_i),
      .record_offset_i(record_offset_i),
      .clear_i        (record_clear_i),
      .lookup_elem_i  (elem_idx_t'(elem_d)),
      .lower_valid_o  (idx_lower_valid),
      .upper_valid_o  (idx_upper_valid),
      .lower_row_o    (idx_lower_row),
      .offset_o       (idx_offset),
      .upper_row_o    (idx_upper_row)
  );

  // An element that crosses into a block read into a row not next to its
  // first row takes a second step, because the two rows may sit in one
  // buffer bank.
  assign idx_split = 6'(idx_offset) + (6'd1 << eew_i) > 6'd32;
  assign idx_two_step = idx_split && idx_upper_row != idx_lower_row + LdRowW'(1);
  assign idx_recorded = idx_lower_valid && (!idx_split || idx_upper_valid);
  assign idx_row = (idx_split || second_q) ? idx_upper_row : idx_lower_row;
  assign idx_passed = idx_row - last_row_q;

  assign beat_end = (vl_t'({k_i, 5'd0}) + vl_t'(BeatBytes)) >> eew_i;
  assign in_beat = started_q && elem_q < vl_i && elem_q < beat_end;
  assign elem_on    = (!masked_i || mask_i[elem_q[ElemW-1:0]])
                      && !(fault_valid_i && elem_q >= fault_elem_i);
  assign step = walk_step(pos_q, 1'b0, eew_i, stride_low_i, stride_small_i);

  // Rows and buffer halves of this step
  always_comb begin
    row0  = first_row_i + LdRowW'(row_q);
    pos   = pos_q;
    need0 = 1'b1;
    need1 = step.split;
    use0  = 1'b1;
    use1  = 1'b1;
    if (indexed_i && second_q) begin
      row0  = idx_upper_row - LdRowW'(1);
      pos   = idx_offset;
      need0 = 1'b0;
      need1 = 1'b1;
      use0  = 1'b0;
    end else if (indexed_i) begin
      row0  = idx_lower_row;
      pos   = idx_offset;
      need1 = idx_split && !idx_two_step;
      use1  = !idx_two_step;
    end
    row1 = row0 + LdRowW'(1);
  end

  // Gather rows are always requested, so a gather step waits for the fill
  // alone
  assign ready0 = row_fill_i[row0] || (!indexed_i && last_seen_i && !row_pend_i[row0]);
  assign ready1 = row_fill_i[row1] || (!indexed_i && last_seen_i && !row_pend_i[row1]);
  // Rows past a fault are taken but never filled, so elements from the
  // fault on only wait for their rows to be taken. The walk never passes
  // a row that is not taken, because passed rows go back to the ring.
  assign rows_ok = indexed_i || 7'(rows_alloc_i - row_q) > 7'(step.split);
  assign fire = active_i && in_beat && rows_ok
                && (!elem_on || ((!indexed_i || idx_recorded)
                                 && (!need0 || ready0) && (!need1 || ready1)));
  assign advance = fire && (!indexed_i || !elem_on || !idx_two_step || second_q);
  assign final_elem = elem_q + vl_t'(1) == vl_i;

  assign buf_rd_en_o = fire && elem_on;
  assign buf_rd_row_o = row0;

  always_comb begin
    elem_d = elem_q;
    if (!started_q) begin
      elem_d = vl_t'(vstart_i);
    end else if (advance) begin
      elem_d = elem_q + vl_t'(1);
    end
  end

  // A gather passes the rows below the last one it read, which later
  // elements may still share
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= 1'b0;
      elem_q     <= '0;
      row_q      <= '0;
      pos_q      <= '0;
      second_q   <= 1'b0;
      last_row_q <= '0;
    end else if (restart_i) begin
      started_q <= 1'b0;
      second_q  <= 1'b0;
    end else if (active_i && !started_q) begin
      started_q  <= 1'b1;
      elem_q     <= elem_d;
      row_q      <= '0;
      pos_q      <= walk_pos(base_offset_i, vstart_i[4:0], stride_low_i[4:0]);
      second_q   <= 1'b0;
      last_row_q <= first_row_i;
    end else if (fire && indexed_i) begin
      elem_q   <= elem_d;
      second_q <= !advance;
      if (elem_on) begin
        row_q      <= row_q + 7'(idx_passed);
        last_row_q <= idx_row;
      end
    end else if (fire) begin
      // The last element closes its rows, so the count reaches every row
      // of the load
      elem_q <= elem_d;
      row_q  <= row_q + 7'(step.split) + 7'(final_elem || !step.stay);
      pos_q  <= step.next;
    end
  end

  // Row counts are kept modulo 128. A strided load can take more rows than
  // the ring holds, but never has more than 64 of them allocated at once.
  assign ready_o  = started_q && !in_beat && !g1_valid_q;
  assign passed_o = row_q;

  // ==========================================================================
  // Element extract
  // ==========================================================================

  typedef struct packed {
    logic              on;
    logic              use0;
    logic              use1;
    logic [4:0]        pos;
    logic [4:0]        dest;
    logic              low_bank;
    logic              err0;
    logic              err1;
    logic [LdRowW-1:0] row0;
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
          use0: use0,
          use1: use1,
          pos: pos,
          dest: 5'(elem_q << eew_i),
          low_bank: row0[0],
          err0: need0 && row_err_i[row0],
          err1: need1 && row_err_i[row1],
          row0: row0
      };
    end
  end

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
  logic       [ 2*BeatBits-1:0] pair_data;
  logic       [2*BeatBytes-1:0] pair_poison;
  logic       [2*BeatBytes-1:0] pair_err;
  logic       [           63:0] elem_data;
  logic       [            7:0] elem_poison;
  logic       [            7:0] elem_err;
  logic       [            7:0] elem_bytes;
  logic       [            7:0] elem_write;
  beat_t                        data_q;
  byte_mask_t                   poison_q;
  byte_mask_t                   err_q;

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

  always_ff @(posedge clk_i) begin
    if (take_i || restart_i) begin
      data_q   <= '0;
      poison_q <= '0;
      err_q    <= '0;
    end else if (g1_valid_q && g1_q.on) begin
      for (int unsigned j = 0; j < 8; j++) begin
        if (elem_write[j]) begin
          data_q[8*(5'(g1_q.dest)+5'(j))+:8] <= elem_data[8*j+:8];
          poison_q[5'(g1_q.dest)+5'(j)]      <= elem_poison[j];
          err_q[5'(g1_q.dest)+5'(j)]         <= elem_err[j];
        end
      end
    end
  end

  assign data_o   = data_q;
  assign poison_o = poison_q;
  assign err_o    = err_q;

  // ==========================================================================
  // Load buffer errors
  // ==========================================================================

  // Words read by one element, less those the element before read from the
  // same rows, so a word shared by neighbours is counted once
  logic       [       7:0] touch;
  logic       [       7:0] count_mask;
  logic       [       7:0] prev_touch_q;
  logic       [LdRowW-1:0] prev_row_q;
  logic                    prev_valid_q;
  logic       [       7:0] ce_mask;
  logic       [       7:0] ue_mask;
  ras_count_t              ce_count;
  ras_count_t              ue_count;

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
    end else if (prev_valid_q && prev_row_q + LdRowW'(1) == g1_q.row0) begin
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
        event_o.loc = RasLocW'({g1_q.row0 + LdRowW'(w / 4), 2'(w % 4)});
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
  /* verilator lint_off SYNCASYNCNET */
  a_take_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> ready_o)
  else $error("strided beat taken before it was assembled");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

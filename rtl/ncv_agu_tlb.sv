// ============================================================================
// ncv_agu_tlb.sv
// Fully associative micro-TLB with mixed page sizes
// ============================================================================

module ncv_agu_tlb
  import ncv_pkg::*;
#(
    parameter int unsigned Entries = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup
    input  logic [VpnW-1:0] lookup_vpn_i,
    input  logic            lookup_store_i,
    output logic            lookup_hit_o,
    output logic [PpnW-1:0] lookup_ppn_o,

    // Fill from an MMU response
    input logic                  fill_valid_i,
    input logic       [VpnW-1:0] fill_vpn_i,
    input logic       [PpnW-1:0] fill_ppn_i,
    input page_size_e            fill_size_i,
    input logic                  fill_perm_r_i,
    input logic                  fill_perm_w_i,

    input logic flush_i
);

  localparam int unsigned IdxW = $clog2(Entries);
  localparam int unsigned Lvl1Bits = 9;
  localparam int unsigned Lvl2Bits = 18;

  typedef struct packed {
    logic [VpnW-1:0] vpn;
    logic [PpnW-1:0] ppn;
    page_size_e      size;
    logic            perm_r;
    logic            perm_w;
  } entry_t;

  entry_t [Entries-1:0] entry_q;
  logic   [Entries-1:0] valid_q;
  logic   [   IdxW-1:0] rr_q;

  // --------------------------------------------------------------------------
  // Page matching
  // --------------------------------------------------------------------------

  // VPN bits a page of the given size ignores
  function automatic logic [VpnW-1:0] page_mask(page_size_e size);
    case (size)
      Page2M:  return {{(VpnW - Lvl1Bits) {1'b1}}, {Lvl1Bits{1'b0}}};
      Page1G:  return {{(VpnW - Lvl2Bits) {1'b1}}, {Lvl2Bits{1'b0}}};
      default: return '1;
    endcase
  endfunction

  function automatic logic [PpnW-1:0] merge_ppn(logic [PpnW-1:0] ppn, logic [PpnW-1:0] low,
                                                page_size_e size);
    logic [PpnW-1:0] keep;
    keep = page_mask(size) [PpnW-1:0];
    return (ppn & keep) | (low & ~keep);
  endfunction

  // --------------------------------------------------------------------------
  // Lookup
  // --------------------------------------------------------------------------

  logic [Entries-1:0] tag_match;
  logic [Entries-1:0] hit;

  always_comb begin
    lookup_ppn_o = '0;
    for (int i = 0; i < Entries; i++) begin
      tag_match[i] = valid_q[i] &&
          (((lookup_vpn_i ^ entry_q[i].vpn) & page_mask(entry_q[i].size)) == '0);
      hit[i] = tag_match[i] && (lookup_store_i ? entry_q[i].perm_w : entry_q[i].perm_r);
      if (hit[i]) begin
        lookup_ppn_o |= merge_ppn(entry_q[i].ppn, lookup_vpn_i[PpnW-1:0], entry_q[i].size);
      end
    end
  end

  // An entry without the permission of the access is a miss, and the MMU is
  // asked again
  assign lookup_hit_o = |hit && !flush_i;

  // --------------------------------------------------------------------------
  // Fill
  // --------------------------------------------------------------------------

  // Entries that overlap the new page are dropped to keep every lookup to
  // one match. The new page takes the first free or overlapping entry, or
  // the round-robin victim when all are live.
  logic [Entries-1:0] overlap;
  logic [Entries-1:0] usable;
  logic               have_usable;
  logic [   IdxW-1:0] usable_idx;
  logic [   IdxW-1:0] victim;

  always_comb begin
    have_usable = 1'b0;
    usable_idx  = '0;
    for (int i = 0; i < Entries; i++) begin
      overlap[i] = valid_q[i] && (((fill_vpn_i ^ entry_q[i].vpn) & page_mask(entry_q[i].size) &
                                   page_mask(fill_size_i)) == '0);
      usable[i] = !valid_q[i] || overlap[i];
    end
    for (int i = Entries - 1; i >= 0; i--) begin
      if (usable[i]) begin
        have_usable = 1'b1;
        usable_idx  = IdxW'(i);
      end
    end
  end

  assign victim = have_usable ? usable_idx : rr_q;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      rr_q    <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else if (fill_valid_i) begin
      valid_q         <= valid_q & ~overlap;
      valid_q[victim] <= 1'b1;
      if (!have_usable) begin
        rr_q <= rr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid_i && !flush_i) begin
      entry_q[victim] <= '{
          vpn: fill_vpn_i & page_mask(fill_size_i),
          ppn: fill_ppn_i & page_mask(fill_size_i) [PpnW-1:0],
          size: fill_size_i,
          perm_r: fill_perm_r_i,
          perm_w: fill_perm_w_i
      };
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */

  single_match_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(tag_match));

  fill_size_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid_i |-> fill_size_i inside {Page4K, Page2M, Page1G});

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

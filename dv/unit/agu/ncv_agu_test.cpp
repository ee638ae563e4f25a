// ============================================================================
// ncv_agu_test.cpp
// Address unit bursts, translation and flush against a model
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vncv_agu_tb.h"
#include "verilated.h"

namespace {

constexpr int kRows = 64;
constexpr int kVlenBytes = 64;
constexpr int kBurstBeats = 4;
constexpr unsigned kCauseIllegal = 2;
constexpr unsigned kCauseLoadAccess = 5;
constexpr unsigned kCauseStoreAccess = 7;
constexpr unsigned kCauseLoadPage = 13;
constexpr unsigned kCauseStorePage = 15;
constexpr unsigned kCauseHwError = 19;

enum Mop { kMopUnit = 0, kMopIdxUnord = 1, kMopStrided = 2, kMopIdxOrd = 3 };
enum Kind { kKindNormal = 0, kKindWhole = 1, kKindMask = 2, kKindFaultFirst = 3 };
enum PageSize { kPage4K = 0, kPage2M = 1, kPage1G = 2 };
enum MmuFault { kMmuOk = 0, kMmuPage = 1, kMmuAccess = 2 };

bool rob_older(unsigned a, unsigned b) {
  return (((a & 0x1f) < (b & 0x1f)) != (((a >> 5) & 1) != ((b >> 5) & 1)));
}

bool flush_hits(bool all, unsigned flush_id, unsigned id) {
  return all || !rob_older(id, flush_id);
}

int emul_regs(unsigned emul) {
  switch (emul) {
    case 1: return 2;
    case 2: return 4;
    case 3: return 8;
    default: return 1;
  }
}

// ----------------------------------------------------------------------------
// Page table
// ----------------------------------------------------------------------------

struct Page {
  uint64_t ppn = 0;
  int size = kPage4K;
  bool perm_r = true;
  bool perm_w = true;
  int fault = kMmuOk;
};

constexpr uint64_t kRegion4K = 0x0000004000000000ull;
constexpr uint64_t kRegion2M = 0x0000008000000000ull;
constexpr uint64_t kRegion1G = 0x000000c000000000ull;
constexpr int kPages4K = 32;

struct PageTable {
  std::array<Page, kPages4K> small;
  Page mid;
  Page large;

  void randomize(std::mt19937_64& rng, bool clean) {
    for (auto& page : small) {
      page = Page{};
      page.ppn = (rng() & 0xfffffffull) | 0x100000ull;
      int pick = int(rng() % 100);
      if (clean) pick = 0;
      if (pick >= 75 && pick < 83) page.perm_w = false;
      if (pick >= 83 && pick < 88) page.perm_r = false;
      if (pick >= 88 && pick < 94) page.fault = kMmuPage;
      if (pick >= 94) page.fault = kMmuAccess;
    }
    mid = Page{};
    mid.size = kPage2M;
    mid.ppn = (rng() & 0xfffffe00ull) | 0x200000ull;
    large = Page{};
    large.size = kPage1G;
    large.ppn = (rng() & 0xfffc0000ull) | 0x4000000ull;
  }

  // Translation as the MMU reports it. Large pages carry junk in the low
  // PPN bits, which the unit must ignore.
  Page lookup(uint64_t vpn, std::mt19937_64& rng) const {
    uint64_t va = vpn << 12;
    if (va >= kRegion4K && va < kRegion4K + kPages4K * 4096ull) return small[(va - kRegion4K) >> 12];
    if (va >= kRegion2M && va < kRegion2M + (2ull << 20)) {
      Page page = mid;
      page.ppn |= rng() & 0x1ff;
      return page;
    }
    if (va >= kRegion1G && va < kRegion1G + (1ull << 30)) {
      Page page = large;
      page.ppn |= rng() & 0x3ffff;
      return page;
    }
    Page none;
    none.fault = kMmuPage;
    return none;
  }

  uint64_t paddr(uint64_t va) const {
    if (va >= kRegion4K && va < kRegion4K + kPages4K * 4096ull)
      return (small[(va - kRegion4K) >> 12].ppn << 12) | (va & 0xfff);
    if (va >= kRegion2M && va < kRegion2M + (2ull << 20)) return (mid.ppn << 12) | (va & 0x1fffff);
    return (large.ppn << 12) | (va & 0x3fffffff);
  }

  // Expected cause of a translation, zero when it succeeds
  unsigned cause(uint64_t va, bool store) const {
    Page page;
    if (va >= kRegion4K && va < kRegion4K + kPages4K * 4096ull) {
      page = small[(va - kRegion4K) >> 12];
    } else if ((va >= kRegion2M && va < kRegion2M + (2ull << 20)) ||
               (va >= kRegion1G && va < kRegion1G + (1ull << 30))) {
      return 0;
    } else {
      return store ? kCauseStorePage : kCauseLoadPage;
    }
    if (page.fault == kMmuAccess) return store ? kCauseStoreAccess : kCauseLoadAccess;
    if (page.fault == kMmuPage || !(store ? page.perm_w : page.perm_r))
      return store ? kCauseStorePage : kCauseLoadPage;
    return 0;
  }
};

// ----------------------------------------------------------------------------
// Instructions and their expected bursts
// ----------------------------------------------------------------------------

struct Burst {
  uint64_t vaddr = 0;
  int beats = 0;
  int vbeat = 0;
  int reg_offset = 0;
  int elem_first = 0;
  bool upper = false;
  bool skip = false;
  bool fault = false;
  unsigned cause = 0;
  unsigned fault_elem = 0;
  uint64_t paddr = 0;
  bool seen = false;
};

struct Instr {
  unsigned id = 0;
  bool store = false;
  int mop = kMopUnit;
  int kind = kKindNormal;
  int nf = 0;
  int eew = 0;
  int emul = 0;
  int vl = 1;
  int vstart = 0;
  bool masked = false;
  uint64_t base = 0;
  int64_t stride = 0;
  int v0_preg = 0;
  std::array<uint8_t, 512> mask{};
  uint8_t poison = 0;

  // Model results
  bool supported = true;
  int first_beat = 0;
  int row_count = 0;
  std::vector<Burst> bursts;
  int fault_index = -1;

  // Progress on the channel
  bool accepted = false;
  bool header_seen = false;
  bool done = false;
  bool flushed = false;
  bool fault_sent = false;
  bool dut_fault = false;
  bool relaxed = false;
  int first_row = 0;
  long first_row_abs = -1;
  int allocated = 0;
  int last_offset = -100000;
  long accept_cycle = -1;
  long first_req_cycle = -1;
};

bool elem_live(const Instr& in, int e) {
  if (e < in.vstart || e >= in.vl) return false;
  if (!in.masked) return true;
  return in.mask[e] || ((in.poison >> (e / 64)) & 1);
}

// Fault, skip and translation of one burst from its active elements
void finish_burst(Instr& in, Burst& burst, bool live, bool poison, unsigned lowest,
                  const PageTable& table) {
  burst.skip = !live;
  burst.fault_elem = lowest;
  if (live && poison) {
    burst.fault = true;
    burst.cause = kCauseHwError;
  } else if (live) {
    burst.cause = table.cause(burst.vaddr, in.store);
    burst.fault = burst.cause != 0;
    if (!burst.fault) burst.paddr = table.paddr(burst.vaddr) & ((1ull << 56) - 1);
  }
  if (burst.fault && in.fault_index < 0) in.fault_index = int(in.bursts.size());
  in.bursts.push_back(burst);
}

// Strided access: every element at base + e * stride, an element that runs
// into the next 32-byte block split in two pieces, and consecutive pieces in
// one block sent as one single-beat request
void build_strided(Instr& in, const PageTable& table) {
  const int eb = 1 << in.eew;
  struct Piece {
    uint64_t block;
    int elem;
    bool upper;
  };
  std::vector<Piece> pieces;
  for (int e = in.vstart; e < in.vl; e++) {
    uint64_t addr = in.base + uint64_t(in.stride) * uint64_t(e);
    pieces.push_back({addr >> 5, e, false});
    if ((addr & 31) + uint64_t(eb) > 32) pieces.push_back({(addr >> 5) + 1, e, true});
  }
  size_t k = 0;
  while (k < pieces.size()) {
    Burst burst;
    burst.vaddr = pieces[k].block << 5;
    burst.beats = 1;
    burst.vbeat = int(in.bursts.size());
    burst.elem_first = pieces[k].elem;
    burst.upper = pieces[k].upper;
    bool live = false;
    bool poison = false;
    unsigned lowest = 0;
    while (k < pieces.size() && (pieces[k].block << 5) == burst.vaddr) {
      int e = pieces[k].elem;
      if (elem_live(in, e)) {
        if (!live) lowest = unsigned(e);
        live = true;
        if (in.masked && ((in.poison >> (e / 64)) & 1)) poison = true;
      }
      k++;
    }
    finish_burst(in, burst, live, poison, lowest, table);
  }
  in.first_beat = 0;
  in.row_count = int(in.bursts.size());
}

void build_model(Instr& in, const PageTable& table) {
  bool strided = in.mop == kMopStrided && in.nf == 0;
  in.supported = ((in.mop == kMopUnit) && (in.kind == kKindWhole || in.nf == 0)) || strided;
  in.bursts.clear();
  in.fault_index = -1;
  if (!in.supported) return;
  if (strided) {
    build_strided(in, table);
    return;
  }
  const int eb = 1 << in.eew;
  const int off = int(in.base & 31);
  const int start = in.vstart * eb;
  const int end = in.vl * eb;
  in.first_beat = (off + start) >> 5;
  const int end_beat = (off + end + 31) >> 5;
  in.row_count = end_beat - in.first_beat;
  uint64_t va = (in.base + start) & ~31ull;
  int vbeat = in.first_beat;
  int left = in.row_count;
  while (left > 0) {
    Burst burst;
    burst.vaddr = va;
    burst.beats = std::min(kBurstBeats - int((va >> 5) & 3), left);
    burst.vbeat = vbeat;
    burst.reg_offset = 32 * vbeat - off;
    const int lo = burst.reg_offset;
    const int hi = lo + 32 * burst.beats;
    bool live = false;
    bool poison = false;
    unsigned lowest = 0;
    for (int e = in.vstart; e < in.vl; e++) {
      if (e * eb + eb <= lo || e * eb >= hi) continue;
      if (!elem_live(in, e)) continue;
      if (!live) lowest = unsigned(e);
      live = true;
      if (in.masked && ((in.poison >> (e / 64)) & 1)) poison = true;
    }
    finish_burst(in, burst, live, poison, lowest, table);
    va += 32ull * burst.beats;
    vbeat += burst.beats;
    left -= burst.beats;
  }
}

// ----------------------------------------------------------------------------
// Test bench
// ----------------------------------------------------------------------------

struct MmuPending {
  int slot;
  uint64_t vpn;
  long due;
  Page page;
};

struct RdPending {
  long due;
  std::array<uint32_t, 8> data;
  unsigned poison;
};

struct Counters {
  long instrs = 0, loads = 0, stores = 0, masked = 0, skips = 0, poison = 0;
  long page_faults = 0, access_faults = 0, unsupported = 0, mmu_requests = 0;
  long out_of_order = 0, flushes = 0, flush_cur = 0, remaps = 0, final_skips = 0;
  long large_pages = 0, strided = 0, split_elems = 0;
};

class Bench {
 public:
  Bench(uint64_t seed, long cycles)
      : rng_(seed), cycles_(cycles), dut_(std::make_unique<Vncv_agu_tb>()) {}

  int run();

 private:
  std::mt19937_64 rng_;
  long cycles_;
  std::unique_ptr<Vncv_agu_tb> dut_;
  long cycle_ = 0;
  int errors_ = 0;
  PageTable table_;
  Counters count_;

  std::deque<Instr> stream_;
  std::deque<Instr> live_;
  unsigned next_id_ = 0;

  std::vector<MmuPending> mmu_;
  std::vector<RdPending> rd_;
  long head_ = 0;
  long tail_ = 0;
  long idle_cycles_ = 0;

  // Knobs
  int chan_ready_pct_ = 85;
  int mmu_ready_pct_ = 70;
  int gnt_pct_ = 70;
  int mmu_max_latency_ = 20;
  int flush_per_mille_ = 3;
  int drain_max_ = 2;
  bool directed_ = false;
  bool flush_tlb_ = false;
  bool held_ = false;
  bool trace_ = std::getenv("AGU_TRACE") != nullptr;
  std::array<uint64_t, 8> held_fields_{};

  bool rand_pct(int pct) { return int(rng_() % 100) < pct; }
  int rand_range(int lo, int hi) { return lo + int(rng_() % uint64_t(hi - lo + 1)); }

  void fail(const std::string& what) {
    if (errors_ < 20) std::printf("cycle %ld: %s\n", cycle_, what.c_str());
    errors_++;
  }

  Instr make_random();
  void make_strided(Instr& in);
  Instr make_bandwidth(uint64_t base);
  void reset();
  void step();
  void on_header();
  void on_request();
  Instr* open_instr();
  void apply_flush(bool all, unsigned id);
  bool directed_bandwidth();
  bool random_phase();
};

Instr Bench::make_random() {
  Instr in;
  in.id = next_id_;
  in.store = rand_pct(40);
  int form = rand_range(0, 99);
  if (form < 16) {
    make_strided(in);
  } else if (form < 72) {
    in.eew = rand_range(0, 3);
    static const int kEmul[] = {0, 1, 2, 3, 5, 6, 7};
    in.emul = kEmul[rand_range(0, 6)];
    int vlmax = (in.emul & 4) ? (kVlenBytes >> (8 - in.emul)) >> in.eew
                              : (emul_regs(in.emul) * kVlenBytes) >> in.eew;
    if (vlmax < 1) {
      in.emul = 0;
      vlmax = kVlenBytes >> in.eew;
    }
    in.vl = rand_range(1, vlmax);
    in.vstart = rand_pct(70) ? 0 : rand_range(0, in.vl - 1);
    in.kind = (!in.store && rand_pct(12)) ? kKindFaultFirst : kKindNormal;
    in.masked = rand_pct(40);
  } else if (form < 82) {
    in.kind = kKindWhole;
    static const int kNf[] = {0, 1, 3, 7};
    in.nf = kNf[rand_range(0, 3)];
    in.eew = rand_range(0, 3);
    in.vl = ((in.nf + 1) * kVlenBytes) >> in.eew;
    in.vstart = rand_pct(80) ? 0 : rand_range(0, in.vl - 1);
  } else if (form < 91) {
    in.kind = kKindMask;
    int vl = rand_range(1, 512);
    in.vl = (vl + 7) / 8;
    in.vstart = rand_pct(80) ? 0 : rand_range(0, in.vl - 1);
  } else {
    static const int kMop[] = {kMopIdxUnord, kMopStrided, kMopIdxOrd, kMopUnit};
    in.mop = kMop[rand_range(0, 3)];
    in.nf = (in.mop == kMopUnit || in.mop == kMopStrided) ? rand_range(1, 7) : rand_range(0, 1);
    in.eew = rand_range(0, 3);
    in.vl = rand_range(1, kVlenBytes >> in.eew);
    in.vstart = rand_range(0, in.vl - 1);
    in.masked = rand_pct(30);
  }
  if (in.masked) {
    int density = rand_range(0, 4);
    for (auto& bit : in.mask) {
      bit = density == 0 ? 0 : (density == 4 ? 1 : uint8_t(int(rng_() % 4) < density));
    }
    if (rand_pct(4)) in.poison = uint8_t(1u << rand_range(0, 7));
    in.v0_preg = rand_range(0, 63);
  }
  int region = rand_range(0, 9);
  if (region < 5) {
    in.base = kRegion4K + uint64_t(rand_range(0, kPages4K * 4096 - 700));
  } else if (region < 8) {
    in.base = kRegion2M + uint64_t(rand_range(0, (2 << 20) - 700));
  } else {
    in.base = kRegion1G + (uint64_t(rng_()) & 0x3fffff00ull) + uint64_t(rand_range(0, 255));
  }
  if (rand_pct(8)) in.base = 0x0000100000000000ull + uint64_t(rand_range(0, 8191));
  // A negative stride walks down from the top of its span
  if (in.mop == kMopStrided && in.stride < 0 && rand_pct(80)) {
    in.base += uint64_t(-in.stride) * uint64_t(in.vl);
  }
  return in;
}

void Bench::make_strided(Instr& in) {
  in.mop = kMopStrided;
  in.eew = rand_range(0, 3);
  static const int kEmul[] = {0, 1, 2, 3, 5, 6, 7};
  in.emul = kEmul[rand_range(0, 6)];
  int vlmax = (in.emul & 4) ? (kVlenBytes >> (8 - in.emul)) >> in.eew
                            : (emul_regs(in.emul) * kVlenBytes) >> in.eew;
  if (vlmax < 1) {
    in.emul = 0;
    vlmax = kVlenBytes >> in.eew;
  }
  in.vl = rand_range(1, vlmax);
  in.vstart = rand_pct(75) ? 0 : rand_range(0, in.vl - 1);
  in.masked = rand_pct(40);
  const int eb = 1 << in.eew;
  switch (rand_range(0, 6)) {
    case 0: in.stride = 0; break;
    case 1: in.stride = eb; break;
    case 2: in.stride = -eb; break;
    case 3: in.stride = rand_range(-40, 40); break;
    case 4: in.stride = rand_range(-300, 300); break;
    case 5: in.stride = rand_pct(50) ? 31 : -31; break;
    default: in.stride = (rand_pct(50) ? 1 : -1) * int64_t(rand_range(1000, 5000)); break;
  }
}

Instr Bench::make_bandwidth(uint64_t base) {
  Instr in;
  in.id = next_id_;
  in.eew = 3;
  in.emul = 3;
  in.vl = 64;
  in.base = base;
  return in;
}

void Bench::reset() {
  dut_->rst_ni = 0;
  dut_->clk_i = 0;
  for (int i = 0; i < 4; i++) {
    dut_->eval();
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
  }
  dut_->rst_ni = 1;
  dut_->eval();
}

Instr* Bench::open_instr() {
  for (auto& in : live_) {
    if (in.accepted && !in.done && !in.flushed) return &in;
  }
  return nullptr;
}

void Bench::on_header() {
  Instr* in = open_instr();
  unsigned id = dut_->hdr_rob_id_o;
  if (!in) {
    fail("header without an accepted instruction");
    return;
  }
  if (in->header_seen) {
    fail("header before the last request of the previous instruction");
    return;
  }
  in->header_seen = true;
  in->first_row = dut_->hdr_first_row_o;
  char buf[256];
  int nregs = std::min(8, emul_regs(in->emul) * (in->nf + 1));
  bool strided = in->supported && in->mop == kMopStrided;
  int row_count = (in->supported && !strided) ? in->row_count : 0;
  int first_beat = (in->supported && !strided) ? in->first_beat : 0;
  bool small = in->stride >= -64 && in->stride < 64;
  if (strided && (int(dut_->hdr_stride_low_o) != int(in->stride & 127) ||
                  bool(dut_->hdr_stride_small_o) != small)) {
    fail("strided header stride fields");
  }
  bool mask_used = in->masked && in->supported;
  bool poisoned = mask_used && in->poison != 0;
  bool mask_ok = true;
  for (int word = 0; word < 16; word++) {
    uint32_t expect = 0;
    for (int bit = 0; bit < 32; bit++) {
      bool value = mask_used ? in->mask[size_t(word * 32 + bit)] : true;
      if (value) expect |= 1u << bit;
    }
    if (dut_->hdr_mask_o[word] != expect) mask_ok = false;
  }
  bool store_hdr = in->store;
  if (id != in->id || bool(dut_->hdr_store_o) != store_hdr || int(dut_->hdr_eew_o) != in->eew ||
      int(dut_->hdr_vl_o) != in->vl || int(dut_->hdr_vstart_o) != in->vstart ||
      bool(dut_->hdr_masked_o) != in->masked || int(dut_->hdr_nregs_o) != nregs ||
      int(dut_->hdr_base_offset_o) != int(in->base & 31) ||
      int(dut_->hdr_first_beat_o) != first_beat || int(dut_->hdr_row_count_o) != row_count ||
      bool(dut_->hdr_mask_poison_o) != poisoned || !mask_ok ||
      (!in->store && int(dut_->hdr_first_row_o) != int(tail_ % kRows))) {
    std::snprintf(buf, sizeof buf,
                  "header mismatch id %u/%u beat %u/%d rows %u/%d first_row %u/%ld mask %d",
                  id, in->id, dut_->hdr_first_beat_o, first_beat, dut_->hdr_row_count_o,
                  row_count, dut_->hdr_first_row_o, tail_ % kRows, int(mask_ok));
    fail(buf);
  }
  if (!in->store) in->first_row_abs = tail_;
}

void Bench::on_request() {
  Instr* in = open_instr();
  char buf[320];
  if (!in || !in->header_seen) {
    fail("request outside an instruction");
    return;
  }
  if (in->first_req_cycle < 0) in->first_req_cycle = cycle_;
  unsigned id = dut_->req_rob_id_o;
  bool last = dut_->req_last_o;
  bool fault = dut_->req_fault_o;
  bool skip = dut_->req_skip_o;
  int reg_offset = int(dut_->req_reg_offset_o);
  if (reg_offset & 0x800) reg_offset -= 0x1000;
  if (id != in->id || bool(dut_->req_store_o) != in->store) fail("request id or direction");

  if (!in->supported) {
    if (!fault || dut_->req_cause_o != kCauseIllegal || !last ||
        int(dut_->req_fault_elem_o) != in->vstart)
      fail("unsupported form must end with one illegal-instruction fault");
    count_.unsupported++;
  } else if (in->fault_sent || in->dut_fault) {
    if (!last || !skip || fault) fail("only a final skip may follow a fault");
    count_.final_skips++;
  } else {
    // Unit-stride bursts are named by their offset, strided ones by their
    // first element piece
    bool strided = in->mop == kMopStrided;
    int key = strided ? 2 * int(dut_->req_elem_first_o) + int(dut_->req_upper_o) : reg_offset;
    int index = -1;
    for (size_t k = 0; k < in->bursts.size(); k++) {
      const Burst& burst = in->bursts[k];
      int burst_key = strided ? 2 * burst.elem_first + int(burst.upper) : burst.reg_offset;
      if (burst_key == key) index = int(k);
    }
    if (index < 0) {
      std::snprintf(buf, sizeof buf, "request at offset %d element %u.%d matches no burst",
                    reg_offset, dut_->req_elem_first_o, int(dut_->req_upper_o));
      fail(buf);
      return;
    }
    Burst& burst = in->bursts[size_t(index)];
    if (burst.seen) fail("burst sent twice");
    burst.seen = true;
    if (strided && reg_offset != 0) fail("strided request with a register offset");
    if (strided && burst.upper) count_.split_elems++;
    int order = strided ? index : reg_offset;
    if (order < in->last_offset) count_.out_of_order++;
    in->last_offset = std::max(in->last_offset, order);
    bool final_burst = index == int(in->bursts.size()) - 1;
    int expect_row = int((in->first_row + burst.vbeat - in->first_beat) % kRows);
    if (int(dut_->req_beats_m1_o) != burst.beats - 1 ||
        (!in->store && int(dut_->req_row_o) != expect_row) || last != final_burst) {
      std::snprintf(buf, sizeof buf, "burst %d shape: beats %u/%d row %u/%d last %d", index,
                    dut_->req_beats_m1_o + 1, burst.beats, dut_->req_row_o, expect_row, int(last));
      fail(buf);
    }
    // An instruction translated across a remap may see either page table,
    // so only the shape of its bursts is checked
    if (!in->relaxed) {
      if (in->fault_index >= 0 && index > in->fault_index && burst.fault) {
        fail("fault above the lowest fault sent first");
      } else if (burst.fault) {
        if (!fault || dut_->req_cause_o != burst.cause || dut_->req_fault_elem_o != burst.fault_elem ||
            skip) {
          std::snprintf(buf, sizeof buf, "burst %d fault: got %d cause %u elem %u, want cause %u elem %u",
                        index, int(fault), dut_->req_cause_o, dut_->req_fault_elem_o, burst.cause,
                        burst.fault_elem);
          fail(buf);
        }
        if (index == in->fault_index) in->fault_sent = true;
        if (burst.cause == kCauseHwError) count_.poison++;
        if (burst.cause == kCauseLoadPage || burst.cause == kCauseStorePage) count_.page_faults++;
        if (burst.cause == kCauseLoadAccess || burst.cause == kCauseStoreAccess) count_.access_faults++;
      } else if (burst.skip) {
        if (!skip || fault) fail("expected a skip request");
        count_.skips++;
      } else if (fault || skip || dut_->req_paddr_o != burst.paddr) {
        std::snprintf(buf, sizeof buf, "burst %d translation: fault %d skip %d pa %llx want %llx",
                      index, int(fault), int(skip), (unsigned long long)dut_->req_paddr_o,
                      (unsigned long long)burst.paddr);
        fail(buf);
      } else if (burst.vaddr >= kRegion2M) {
        count_.large_pages++;
      }
    }
    if (fault && !in->fault_sent && !in->relaxed) fail("fault that is not the lowest one");
    if (fault) in->dut_fault = true;
  }

  if (last) {
    if (in->supported && !in->relaxed) {
      int limit = in->fault_index >= 0 ? in->fault_index : int(in->bursts.size());
      for (int k = 0; k < limit; k++) {
        if (!in->bursts[size_t(k)].seen) fail("instruction ended with a burst below the fault unsent");
      }
      if (in->fault_index >= 0 && !in->fault_sent) fail("instruction ended without its fault");
    }
    int rows = (in->store || !in->supported) ? 0 : in->row_count;
    if (in->allocated != rows) {
      std::snprintf(buf, sizeof buf, "rows allocated %d, header promised %d", in->allocated, rows);
      fail(buf);
    }
    in->done = true;
    count_.instrs++;
    (in->store ? count_.stores : count_.loads)++;
    if (in->masked) count_.masked++;
    if (in->supported && in->mop == kMopStrided) count_.strided++;
  }
}

void Bench::apply_flush(bool all, unsigned id) {
  count_.flushes++;
  long rollback = tail_;
  for (auto& in : live_) {
    if (in.flushed || !flush_hits(all, id, in.id)) continue;
    if (in.accepted && !in.done) count_.flush_cur++;
    in.flushed = true;
    if (in.first_row_abs >= 0) rollback = std::min(rollback, in.first_row_abs);
  }
  tail_ = rollback;
  head_ = std::min(head_, tail_);
  while (!stream_.empty() && flush_hits(all, id, stream_.front().id)) stream_.pop_front();
  if (!all) next_id_ = id;
}

// One clock cycle: drive, evaluate, check the handshakes, then the edge
void Bench::step() {
  auto& dut = *dut_;

  // Micro-op offer
  bool offer = !stream_.empty();
  dut.uop_valid_i = offer;
  if (offer) {
    const Instr& in = stream_.front();
    dut.uop_rob_id_i = in.id;
    dut.uop_store_i = in.store;
    dut.uop_mop_i = unsigned(in.mop);
    dut.uop_kind_i = unsigned(in.kind);
    dut.uop_nf_i = unsigned(in.nf);
    dut.uop_eew_i = unsigned(in.eew);
    dut.uop_emul_i = unsigned(in.emul);
    dut.uop_vl_i = unsigned(in.vl);
    dut.uop_vstart_i = unsigned(in.vstart);
    dut.uop_masked_i = in.masked;
    dut.uop_base_i = in.base;
    dut.uop_stride_i = uint64_t(in.stride);
    dut.uop_v0_preg_i = unsigned(in.v0_preg);
    dut.uop_vd_preg_i = 0x123456789abull;
  }

  // VRF read responses, two cycles after the grant
  dut.rd_gnt_i = rand_pct(gnt_pct_);
  dut.rd_rsp_valid_i = 0;
  for (int w = 0; w < 8; w++) dut.rd_rsp_data_i[w] = uint32_t(rng_());
  dut.rd_rsp_poison_i = 0;
  for (auto it = rd_.begin(); it != rd_.end(); ++it) {
    if (it->due != cycle_) continue;
    dut.rd_rsp_valid_i = 1;
    for (int w = 0; w < 8; w++) dut.rd_rsp_data_i[w] = it->data[size_t(w)];
    dut.rd_rsp_poison_i = it->poison;
    rd_.erase(it);
    break;
  }

  // MMU responses in any order, one per cycle
  dut.mmu_req_ready_i = rand_pct(mmu_ready_pct_);
  dut.mmu_rsp_valid_i = 0;
  std::vector<size_t> due;
  for (size_t k = 0; k < mmu_.size(); k++) {
    if (mmu_[k].due <= cycle_) due.push_back(k);
  }
  if (!due.empty()) {
    size_t pick = due[size_t(rng_() % due.size())];
    const Page& page = mmu_[pick].page;
    dut.mmu_rsp_valid_i = 1;
    dut.mmu_rsp_slot_i = unsigned(mmu_[pick].slot);
    dut.mmu_rsp_ppn_i = page.ppn & ((1ull << 44) - 1);
    dut.mmu_rsp_size_i = unsigned(page.size);
    dut.mmu_rsp_perm_r_i = page.perm_r;
    dut.mmu_rsp_perm_w_i = page.perm_w;
    dut.mmu_rsp_fault_i = unsigned(page.fault);
    if (trace_) {
      std::printf("%ld: mmu rsp slot %d vpn %llx fault %d r %d w %d\n", cycle_, mmu_[pick].slot,
                  (unsigned long long)mmu_[pick].vpn, page.fault, int(page.perm_r),
                  int(page.perm_w));
    }
    mmu_.erase(mmu_.begin() + long(pick));
  }

  // TLB flush, sometimes with a new page table. Bursts of an instruction
  // in flight may then use either table, so only their shape is checked,
  // but every later instruction must see the new one.
  dut.tlb_flush_i = flush_tlb_;
  flush_tlb_ = false;
  if (!directed_ && int(rng_() % 1000) < 2) {
    table_.randomize(rng_, false);
    dut.tlb_flush_i = 1;
    count_.remaps++;
    for (auto& in : live_) {
      if (in.accepted && !in.done && !in.flushed) in.relaxed = true;
    }
  } else if (!directed_ && rand_pct(1)) {
    dut.tlb_flush_i = 1;
  }

  // Rows and channel
  dut.lsu_ready_i = rand_pct(chan_ready_pct_);
  dut.rows_free_i = unsigned(kRows - (tail_ - head_));
  dut.row_tail_i = unsigned(tail_ % kRows);

  // Flush of the current instruction, a younger one or everything
  dut.flush_valid_i = 0;
  dut.flush_all_i = 0;
  dut.flush_rob_id_i = 0;
  bool flush = false;
  bool flush_all = false;
  unsigned flush_id = 0;
  if (!directed_ && int(rng_() % 1000) < flush_per_mille_) {
    Instr* cur = open_instr();
    flush = true;
    flush_all = rand_pct(40) || !cur;
    flush_id = cur ? (cur->id + unsigned(rand_range(0, 2))) & 0x3f : 0;
    dut.flush_valid_i = 1;
    dut.flush_all_i = flush_all;
    dut.flush_rob_id_i = flush_id;
  }

  dut.clk_i = 0;
  dut.eval();

  if (trace_) {
    std::printf("%ld: uop %d/%d id %u | lsu %d/%d insn %d hid %u rid %u off %d last %d | flush %d %d %u\n",
                cycle_, int(dut.uop_valid_i), int(dut.uop_ready_o), dut.uop_rob_id_i,
                int(dut.lsu_valid_o), int(dut.lsu_ready_i), int(dut.lsu_is_insn_o), dut.hdr_rob_id_o,
                dut.req_rob_id_o, int(dut.req_reg_offset_o), int(dut.req_last_o), int(flush),
                int(flush_all), flush_id);
  }

  // Handshakes of this cycle
  if (flush) apply_flush(flush_all, flush_id);

  if (offer && dut.uop_ready_o) {
    Instr in = stream_.empty() ? Instr{} : stream_.front();
    bool gone = stream_.empty() || in.id != dut.uop_rob_id_i;
    if (!gone) {
      stream_.pop_front();
      in.accepted = true;
      in.accept_cycle = cycle_;
      build_model(in, table_);
      if (trace_) {
        std::printf("%ld: accept id %u store %d base %llx eew %d vl %d vstart %d masked %d bursts %zu fault %d\n",
                    cycle_, in.id, int(in.store), (unsigned long long)in.base, in.eew, in.vl,
                    in.vstart, int(in.masked), in.bursts.size(), in.fault_index);
      }
      live_.push_back(in);
      while (live_.size() > 8 && (live_.front().done || live_.front().flushed)) live_.pop_front();
    }
  }

  // The read returns the mask of the instruction being generated
  if (dut.rd_valid_o && dut.rd_gnt_i) {
    Instr* cur = live_.empty() ? nullptr : &live_.back();
    if (cur && (cur->done || cur->flushed)) cur = nullptr;
    RdPending pending{cycle_ + 2, {}, 0};
    bool matches = cur && cur->masked && int(dut.rd_preg_o) == cur->v0_preg;
    // A read granted in a flush cycle may belong to the purged instruction
    if (!matches && !flush) fail("VRF read of a register other than v0 of the current instruction");
    if (matches) {
      int beat = dut.rd_beat_o;
      for (int w = 0; w < 8; w++) {
        uint32_t word = 0;
        for (int bit = 0; bit < 32; bit++) {
          if (cur->mask[size_t(beat * 256 + w * 32 + bit)]) word |= 1u << bit;
        }
        pending.data[size_t(w)] = word;
      }
      pending.poison = (cur->poison >> (4 * beat)) & 0xf;
    }
    rd_.push_back(pending);
  }

  if (dut.mmu_req_valid_o && dut.mmu_req_ready_i) {
    for (const auto& pending : mmu_) {
      if (pending.slot == int(dut.mmu_req_slot_o)) fail("MMU slot reused while outstanding");
    }
    if (mmu_.size() >= 2) fail("more than two MMU misses outstanding");
    // A dropped slot still sends its request, so the page may belong to a
    // recent instruction that faulted or was purged
    bool known = false;
    for (const auto& in : live_) {
      for (const auto& burst : in.bursts) {
        if ((burst.vaddr >> 12) == dut.mmu_req_vpn_o && in.store == bool(dut.mmu_req_store_o)) known = true;
      }
    }
    if (!known) fail("MMU request for a page no recent burst needs");
    // The walk sees the page table of the cycle the MMU takes the request
    mmu_.push_back(MmuPending{int(dut.mmu_req_slot_o), dut.mmu_req_vpn_o,
                              cycle_ + rand_range(1, mmu_max_latency_),
                              table_.lookup(dut.mmu_req_vpn_o, rng_)});
    count_.mmu_requests++;
    if (trace_) {
      std::printf("%ld: mmu req slot %u vpn %llx store %d\n", cycle_, dut.mmu_req_slot_o,
                  (unsigned long long)dut.mmu_req_vpn_o, int(dut.mmu_req_store_o));
    }
  }

  // A transfer that was not taken stays unchanged unless a flush purged it
  std::array<uint64_t, 8> fields{};
  if (dut.lsu_is_insn_o) {
    fields = {1, dut.hdr_rob_id_o, dut.hdr_first_row_o, dut.hdr_row_count_o, dut.hdr_first_beat_o,
              dut.hdr_vl_o, dut.hdr_vstart_o, dut.hdr_mask_o[0]};
  } else {
    fields = {0,
              dut.req_rob_id_o,
              dut.req_paddr_o,
              dut.req_reg_offset_o,
              dut.req_row_o,
              dut.req_fault_elem_o,
              dut.req_cause_o,
              uint64_t(dut.req_last_o) << 2 | uint64_t(dut.req_fault_o) << 1 | dut.req_skip_o};
  }
  if (held_ && !flush) {
    if (!dut.lsu_valid_o) {
      fail("channel transfer withdrawn");
    } else if (fields != held_fields_) {
      for (size_t k = 0; k < fields.size(); k++) {
        if (fields[k] != held_fields_[k]) {
          fail("channel transfer changed while waiting, field " + std::to_string(k));
        }
      }
    }
  }
  held_ = dut.lsu_valid_o && !dut.lsu_ready_i;
  held_fields_ = fields;

  if (dut.lsu_valid_o && dut.lsu_ready_i) {
    idle_cycles_ = 0;
    if (dut.lsu_is_insn_o) {
      on_header();
    } else {
      on_request();
    }
  }

  if (dut.row_alloc_valid_o) {
    Instr* cur = nullptr;
    for (auto& in : live_) {
      if (in.accepted && !in.flushed && in.header_seen && !in.store && in.supported) cur = &in;
    }
    long count = long(dut.row_alloc_count_o);
    if (count < 1 || count > kBurstBeats || count > kRows - (tail_ - head_)) {
      fail("row allocation without room");
    }
    if (!cur) {
      fail("row allocation outside a load");
    } else {
      cur->allocated += int(count);
      if (cur->allocated > cur->row_count) fail("more rows than the header promised");
    }
    tail_ += count;
  }

  dut.clk_i = 1;
  dut.eval();
  dut.clk_i = 0;
  cycle_++;

  // The memory engine frees rows of finished loads at its own pace
  long done_rows = tail_;
  for (const auto& in : live_) {
    if (in.accepted && !in.done && !in.flushed && in.first_row_abs >= 0)
      done_rows = std::min(done_rows, in.first_row_abs);
  }
  head_ = std::min(done_rows, head_ + rand_range(0, drain_max_));

  if (open_instr() || !stream_.empty()) idle_cycles_++;
}

// Back-to-back vle64 at LMUL 8 through one warm 2 MiB page
bool Bench::directed_bandwidth() {
  directed_ = true;
  chan_ready_pct_ = 100;
  mmu_ready_pct_ = 100;
  gnt_pct_ = 100;
  mmu_max_latency_ = 5;
  drain_max_ = 64;
  table_.randomize(rng_, true);
  constexpr int kCount = 32;
  for (int k = 0; k < kCount; k++) {
    stream_.push_back(make_bandwidth(kRegion2M + 512ull * unsigned(k)));
    next_id_ = (next_id_ + 1) & 0x3f;
  }
  long start = -1;
  int slow_first = 0;
  while ((!stream_.empty() || open_instr()) && idle_cycles_ < 2000) {
    step();
    for (const auto& in : live_) {
      if (in.id == 1 && in.accepted && start < 0) start = in.accept_cycle;
    }
  }
  for (const auto& in : live_) {
    if (in.done && in.id >= 1 && in.first_req_cycle - in.accept_cycle > 2) slow_first++;
  }
  if (slow_first) fail("first request later than two cycles after intake");
  if (count_.mmu_requests > 2) fail("the warm 2 MiB page missed in the TLB");
  double per_instr = double(cycle_ - start) / double(kCount - 1);
  std::printf("bandwidth: %.2f cycles per 16-beat vle64, first request %s\n", per_instr,
              slow_first ? "late" : "two cycles after intake");
  if (per_instr > 16.0) fail("address unit slower than one beat per cycle");
  directed_ = false;
  chan_ready_pct_ = 85;
  mmu_ready_pct_ = 70;
  gnt_pct_ = 70;
  mmu_max_latency_ = 20;
  drain_max_ = 2;
  return errors_ == 0;
}

bool Bench::random_phase() {
  table_.randomize(rng_, false);
  flush_tlb_ = true;
  while (cycle_ < cycles_ && errors_ == 0) {
    while (stream_.size() < 2) {
      stream_.push_back(make_random());
      next_id_ = (next_id_ + 1) & 0x3f;
    }
    step();
    if (idle_cycles_ > 5000) {
      fail("no channel progress for 5000 cycles");
      break;
    }
  }
  return errors_ == 0;
}

int Bench::run() {
  reset();
  directed_bandwidth();
  random_phase();

  std::printf(
      "instrs %ld (loads %ld stores %ld masked %ld unsupported %ld) skips %ld final skips %ld\n"
      "faults: poison %ld page %ld access %ld; mmu requests %ld, out of order %ld, large pages %ld\n"
      "flushes %ld (current %ld), remaps %ld, strided %ld (split elements %ld)\n",
      count_.instrs, count_.loads, count_.stores, count_.masked, count_.unsupported, count_.skips,
      count_.final_skips, count_.poison, count_.page_faults, count_.access_faults,
      count_.mmu_requests, count_.out_of_order, count_.large_pages, count_.flushes,
      count_.flush_cur, count_.remaps, count_.strided, count_.split_elems);

  // A run that never reached a case has not tested it
  const std::pair<const char*, long> needed[] = {
      {"loads", count_.loads},          {"stores", count_.stores},
      {"masked", count_.masked},        {"skips", count_.skips},
      {"poison faults", count_.poison}, {"page faults", count_.page_faults},
      {"access faults", count_.access_faults}, {"out-of-order bursts", count_.out_of_order},
      {"flushes of a live instruction", count_.flush_cur}, {"remaps", count_.remaps},
      {"unsupported forms", count_.unsupported}, {"final skips", count_.final_skips},
      {"strided instructions", count_.strided}, {"split strided elements", count_.split_elems}};
  for (const auto& item : needed) {
    if (item.second == 0) fail(std::string("case never reached: ") + item.first);
  }
  if (errors_) {
    std::printf("FAIL: %d errors\n", errors_);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = argc > 1 ? std::strtoull(argv[1], nullptr, 0) : 1;
  long cycles = argc > 2 ? std::strtol(argv[2], nullptr, 0) : 200000;
  Verilated::commandArgs(argc, argv);
  std::printf("seed %llu, %ld cycles\n", (unsigned long long)seed, cycles);
  Bench bench(seed, cycles);
  int rc = bench.run();
  return rc;
}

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

// Miss slots of the unit under test, set with its TlbMisses parameter
#ifndef NCV_AGU_TLB_MISSES
#define NCV_AGU_TLB_MISSES 2
#endif

namespace {

constexpr int kTlbMisses = NCV_AGU_TLB_MISSES;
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

// Pages whose virtual page numbers use the top bits of the 52-bit field,
// mapped into the 44-bit physical page space
constexpr uint64_t kRegionHigh = 0xfedcba9876540000ull;
constexpr int kPagesHigh = 8;

struct PageTable {
  std::array<Page, kPages4K> small;
  std::array<Page, kPagesHigh> high;
  Page mid;
  Page large;

  static bool in_high(uint64_t va) {
    return va >= kRegionHigh && va < kRegionHigh + kPagesHigh * 4096ull;
  }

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
    for (auto& page : high) {
      page = Page{};
      page.ppn = (rng() & 0xfffffffffull) | 0x80000000000ull;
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
    if (in_high(va)) return high[(va - kRegionHigh) >> 12];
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
    if (in_high(va)) return (high[(va - kRegionHigh) >> 12].ppn << 12) | (va & 0xfff);
    if (va >= kRegion2M && va < kRegion2M + (2ull << 20)) return (mid.ppn << 12) | (va & 0x1fffff);
    return (large.ppn << 12) | (va & 0x3fffffff);
  }

  // Expected cause of a translation, zero when it succeeds
  unsigned cause(uint64_t va, bool store) const {
    Page page;
    if (va >= kRegion4K && va < kRegion4K + kPages4K * 4096ull) {
      page = small[(va - kRegion4K) >> 12];
    } else if ((va >= kRegion2M && va < kRegion2M + (2ull << 20)) ||
               (va >= kRegion1G && va < kRegion1G + (1ull << 30)) || in_high(va)) {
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
  int piece = 0;
  int offset = 0;
  bool shared = false;
  int row = -1;
  bool index_poison = false;
  bool skip = false;
  bool fault = false;
  unsigned cause = 0;
  unsigned fault_elem = 0;
  uint64_t paddr = 0;
  bool seen = false;

  // A unit-stride burst with a poisoned mask bit faults at its lowest
  // active element from a poisoned word. When clean active elements lie
  // below that one, the fault goes first as a note, and then the body
  // accesses the beats that hold bytes below the faulting element.
  bool poisoned = false;
  bool note = false;
  int body_beats = 0;
  unsigned body_cause = 0;
  unsigned body_elem = 0;
  uint64_t body_paddr = 0;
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
  bool stride_x0 = false;
  int v0_preg = 0;
  std::array<uint8_t, 512> mask{};
  uint8_t poison = 0;
  int index_eew = 0;
  int index_emul = 0;
  std::array<uint64_t, 512> index{};
  uint64_t index_poison = 0;
  std::array<int, 8> index_preg{};

  // Model results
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
  int note_open = -1;
  int last_offset = -100000;
  long accept_cycle = -1;
  long first_req_cycle = -1;
  int requests = 0;
};

// Bytes of one element, or of one segment of nf + 1 fields
int seg_bytes(const Instr& in) {
  const int fields = (in.kind == kKindWhole) ? 1 : in.nf + 1;
  return fields << in.eew;
}

int seg_pieces(uint64_t addr, int size) { return int(((addr & 31) + uint64_t(size) - 1) >> 5) + 1; }

bool is_segment(const Instr& in) { return in.nf != 0 && in.kind != kKindWhole; }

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

// Bytes of a run of size bytes at addr that fall in 32-byte block block
uint32_t block_bytes(uint64_t addr, int size, uint64_t block) {
  uint32_t bytes = 0;
  for (int b = 0; b < size; b++) {
    if (((addr + uint64_t(b)) >> 5) == block) bytes |= 1u << ((addr + uint64_t(b)) & 31);
  }
  return bytes;
}

// Strided access: every element (or segment) at base + e * stride, one
// piece per 32-byte block it touches. Consecutive pieces in one block are
// sent as one single-beat request when none of their bytes overlap. With
// rs2 = x0 the V specification allows fewer accesses than elements, and
// every run of pieces in one block is one request. A request that starts
// with a later piece carries its element's start in the first block as offset.
void build_strided(Instr& in, const PageTable& table) {
  const int size = seg_bytes(in);
  struct Piece {
    uint64_t block;
    int elem;
    int piece;
    int offset;
    uint32_t bytes;
  };
  std::vector<Piece> pieces;
  // The header carries seven stride bits, so pieces of different elements
  // share a request only while the stride is small
  const bool small = in.stride >= -64 && in.stride < 64;
  for (int e = in.vstart; e < in.vl; e++) {
    uint64_t addr = in.base + uint64_t(in.stride) * uint64_t(e);
    for (int part = 0; part < seg_pieces(addr, size); part++) {
      const uint64_t block = (addr >> 5) + uint64_t(part);
      pieces.push_back({block, e, part, int(addr & 31), block_bytes(addr, size, block)});
    }
  }
  size_t k = 0;
  while (k < pieces.size()) {
    Burst burst;
    burst.vaddr = pieces[k].block << 5;
    burst.beats = 1;
    burst.vbeat = int(in.bursts.size());
    burst.elem_first = pieces[k].elem;
    burst.piece = pieces[k].piece;
    burst.offset = pieces[k].piece != 0 ? pieces[k].offset : 0;
    bool live = false;
    bool poison = false;
    unsigned lowest = 0;
    uint32_t covered = 0;
    while (k < pieces.size() && (pieces[k].block << 5) == burst.vaddr &&
           (covered == 0 || in.stride_x0 || (small && (covered & pieces[k].bytes) == 0))) {
      covered |= pieces[k].bytes;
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

bool is_indexed(int mop) { return mop == kMopIdxUnord || mop == kMopIdxOrd; }

// Indexed access from the V specification: element e at base plus the
// zero-extended index e, one request per element piece in element order.
// A gather piece in the block of the last active piece before it reads
// nothing and shares that piece's row. Every other active piece takes the
// next row, a poisoned one included. Every piece carries its element's start
// in the first block as offset.
void build_indexed(Instr& in, const PageTable& table) {
  const int size = seg_bytes(in);
  bool prev_valid = false;
  uint64_t prev_block = 0;
  int rows = 0;
  int last_row = -1;
  for (int e = in.vstart; e < in.vl; e++) {
    const uint64_t addr = in.base + in.index[size_t(e)];
    const bool live = elem_live(in, e);
    const bool mask_poison = in.masked && ((in.poison >> (e / 64)) & 1);
    const bool index_poison = (in.index_poison >> ((e << in.index_eew) >> 3)) & 1;
    const bool poison = live && (mask_poison || index_poison);
    const int pieces = seg_pieces(addr, size);
    for (int part = 0; part < pieces; part++) {
      Burst burst;
      const uint64_t block = (addr >> 5) + uint64_t(part);
      burst.vaddr = block << 5;
      burst.beats = 1;
      burst.vbeat = int(in.bursts.size());
      burst.elem_first = e;
      burst.piece = part;
      burst.offset = int(addr & 31);
      burst.skip = !live;
      burst.fault_elem = unsigned(e);
      if (poison) {
        burst.fault = true;
        burst.cause = kCauseHwError;
        burst.index_poison = !mask_poison;
        burst.row = rows++;
      } else if (live) {
        burst.shared = !in.store && prev_valid && block == prev_block;
        if (burst.shared) {
          burst.row = last_row;
        } else {
          burst.cause = table.cause(burst.vaddr, in.store);
          burst.fault = burst.cause != 0;
          if (!burst.fault) burst.paddr = table.paddr(burst.vaddr) & ((1ull << 56) - 1);
          burst.row = rows++;
          last_row = burst.row;
        }
        prev_valid = true;
        prev_block = block;
      }
      if (burst.fault && in.fault_index < 0) in.fault_index = int(in.bursts.size());
      in.bursts.push_back(burst);
    }
  }
  in.first_beat = 0;
  in.row_count = rows;
}

void build_model(Instr& in, const PageTable& table) {
  bool strided = in.mop == kMopStrided;
  bool indexed = is_indexed(in.mop);
  in.bursts.clear();
  in.fault_index = -1;
  if (strided) {
    build_strided(in, table);
    return;
  }
  if (indexed) {
    build_indexed(in, table);
    return;
  }
  // Unit-stride forms are one byte run, a segment access included
  const int eb = seg_bytes(in);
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
    unsigned poison_elem = 0;
    for (int e = in.vstart; e < in.vl; e++) {
      if (e * eb + eb <= lo || e * eb >= hi) continue;
      if (!elem_live(in, e)) continue;
      if (!live) lowest = unsigned(e);
      live = true;
      if (in.masked && ((in.poison >> (e / 64)) & 1) && !poison) {
        poison = true;
        poison_elem = unsigned(e);
      }
    }
    finish_burst(in, burst, live, poison, poison ? poison_elem : lowest, table);
    Burst& done = in.bursts.back();
    done.poisoned = live && poison;
    if (done.poisoned && lowest < poison_elem) {
      // Beats of the burst with a byte below the faulting element
      const int below = int(poison_elem) * eb - lo;
      done.note = true;
      done.body_beats = (below + 31) / 32;
      done.body_elem = lowest;
      done.body_cause = table.cause(burst.vaddr, in.store);
      if (done.body_cause == 0) done.body_paddr = table.paddr(burst.vaddr) & ((1ull << 56) - 1);
    }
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
  long page_faults = 0, access_faults = 0, mmu_requests = 0;
  long out_of_order = 0, flushes = 0, flush_cur = 0, remaps = 0, final_skips = 0;
  long large_pages = 0, strided = 0, split_elems = 0, flushed_taken = 0, flushed_waiting = 0;
  long indexed = 0, ordered = 0, shared = 0, index_poison = 0, index_split = 0, long_gathers = 0;
  long segments[3] = {0, 0, 0}, three_pieces = 0, segment_ff = 0;
  long segment_nf[8] = {0, 0, 0, 0, 0, 0, 0, 0}, segment_masked = 0, segment_skips = 0;
  long segment_traps = 0, segment_resumed = 0, segment_full = 0, segment_frac_index = 0;
  long overlap = 0, stride_x0 = 0;
  long poison_bodies = 0, poison_unaligned_bodies = 0, poison_segment_bodies = 0;
  long poison_body_faults = 0;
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
  std::array<long, 2> slot_responses_{};

  // Knobs
  int chan_ready_pct_ = 85;
  int mmu_ready_pct_ = 70;
  int gnt_pct_ = 70;
  int mmu_max_latency_ = 20;
  int flush_per_mille_ = 3;
  int drain_max_ = 2;
  bool directed_ = false;
  bool flush_tlb_ = false;
  bool kill_all_ = false;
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
  void make_indexed(Instr& in);
  Instr make_bandwidth(uint64_t base);
  void reset();
  void step();
  void on_header();
  void on_request();
  Instr* open_instr();
  void apply_flush(bool all, unsigned id);
  bool directed_bandwidth();
  bool directed_kill_waiting(bool header);
  bool directed_gather_rate();
  bool directed_overlap();
  bool directed_high_pages();
  bool directed_poison_mask();
  bool random_phase();
};

Instr Bench::make_random() {
  Instr in;
  in.id = next_id_;
  in.store = rand_pct(40);
  int form = rand_range(0, 119);
  if (form < 16) {
    make_strided(in);
  } else if (form >= 100) {
    make_indexed(in);
  } else if (form < 72 || form >= 91) {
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
  }
  // Segment forms keep EMUL x fields within eight registers
  if (in.kind != kKindWhole && in.kind != kKindMask && rand_pct(25)) {
    const int regs = (in.emul & 4) ? 1 : emul_regs(in.emul);
    if (8 / regs >= 2) in.nf = rand_range(1, 8 / regs - 1);
  }
  // A stride just past the segment, where the next segment can start in the
  // last block of this one
  if (in.mop == kMopStrided && in.nf != 0 && rand_pct(30)) {
    in.stride = (rand_pct(50) ? 1 : -1) * int64_t(seg_bytes(in) + rand_range(0, 31));
    in.stride_x0 = false;
  }
  if (is_indexed(in.mop)) return in;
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
    case 0:
      in.stride = 0;
      in.stride_x0 = rand_pct(50);
      break;
    case 1: in.stride = eb; break;
    case 2: in.stride = -eb; break;
    case 3: in.stride = rand_range(-40, 40); break;
    case 4: in.stride = rand_range(-300, 300); break;
    case 5: in.stride = rand_pct(50) ? 31 : -31; break;
    default: in.stride = (rand_pct(50) ? 1 : -1) * int64_t(rand_range(1000, 5000)); break;
  }
}

// Index EEW 8 to 64 against every SEW, with the data and index EMUL legal.
// The index patterns give random gathers, runs of neighbours that share a
// block, repeated addresses and elements on page and block edges.
void Bench::make_indexed(Instr& in) {
  in.mop = rand_pct(50) ? kMopIdxUnord : kMopIdxOrd;
  in.eew = rand_range(0, 3);
  in.index_eew = rand_range(0, 3);
  int lmul = 0;
  int index_lmul = 0;
  do {
    lmul = rand_range(-3, 3);
    index_lmul = lmul + in.index_eew - in.eew;
  } while (index_lmul < -3 || index_lmul > 3 || ((kVlenBytes << (lmul + 3)) >> 3) >> in.eew < 1);
  in.emul = lmul >= 0 ? lmul : 8 + lmul;
  in.index_emul = index_lmul >= 0 ? index_lmul : 8 + index_lmul;
  const int vlmax = ((kVlenBytes << (lmul + 3)) >> 3) >> in.eew;
  in.vl = rand_range(1, vlmax);
  in.vstart = rand_pct(75) ? 0 : rand_range(0, in.vl - 1);
  in.masked = rand_pct(40);
  if (in.masked) {
    int density = rand_range(0, 4);
    for (auto& bit : in.mask) {
      bit = density == 0 ? 0 : (density == 4 ? 1 : uint8_t(int(rng_() % 4) < density));
    }
    if (rand_pct(4)) in.poison = uint8_t(1u << rand_range(0, 7));
  }
  in.v0_preg = rand_range(0, 63);
  std::vector<int> pregs;
  while (pregs.size() < 8) {
    int preg = rand_range(0, 63);
    if (preg != in.v0_preg && std::find(pregs.begin(), pregs.end(), preg) == pregs.end())
      pregs.push_back(preg);
  }
  std::copy(pregs.begin(), pregs.end(), in.index_preg.begin());

  // Base and index span inside one mapped region
  const uint64_t index_max = in.index_eew == 3 ? ~0ull : (1ull << (8 << in.index_eew)) - 1;
  const uint64_t span = std::min<uint64_t>(index_max, 0x10000);
  int region = rand_range(0, 9);
  if (region < 5) {
    in.base = kRegion4K + uint64_t(rand_range(0, kPages4K * 4096 - 0x10000 - 64));
  } else if (region < 8) {
    in.base = kRegion2M + uint64_t(rand_range(0, (2 << 20) - 0x10000 - 64));
  } else {
    in.base = kRegion1G + (uint64_t(rng_()) & 0x3ff00000ull) + uint64_t(rand_range(0, 255));
  }
  const int eb = 1 << in.eew;
  const int pattern = rand_range(0, 4);
  const uint64_t start = uint64_t(rand_range(0, int(span / 2)));
  for (int e = 0; e < 512; e++) {
    uint64_t value = 0;
    switch (pattern) {
      case 0: value = rng_() % (span + 1); break;
      case 1: value = start + uint64_t(e * eb) + (rand_pct(10) ? uint64_t(rand_range(0, 40)) : 0); break;
      case 2: value = start + uint64_t(rand_range(0, 3) * eb); break;
      case 3: value = uint64_t(rand_range(1, 15)) * 4096 - uint64_t(rand_range(0, 2 * eb)); break;
      default: value = start + 32 * uint64_t(rand_range(0, 8)) + uint64_t(rand_range(28, 31)); break;
    }
    in.index[size_t(e)] = value & index_max & (span | (span - 1));
  }
  if (rand_pct(5)) in.index_poison = 1ull << rand_range(0, ((in.vl << in.index_eew) - 1) >> 3);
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
  bool strided = in->mop == kMopStrided || is_indexed(in->mop);
  int row_count = strided ? 0 : in->row_count;
  int first_beat = strided ? 0 : in->first_beat;
  // Overlapping elements never share a request unless rs2 = x0
  const bool apart = in->stride >= seg_bytes(*in) || in->stride <= -seg_bytes(*in);
  bool small = in->stride >= -64 && in->stride < 64 && (apart || in->stride_x0);
  if (in->mop == kMopStrided && strided && (int(dut_->hdr_stride_low_o) != int(in->stride & 127) ||
                  bool(dut_->hdr_stride_small_o) != small)) {
    fail("strided header stride fields");
  }
  bool mask_used = in->masked;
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
  in->requests++;
  if (trace_) {
    std::printf("%ld: request elem %u.%d pa %llx fault %d skip %d shared %d offset %u\n", cycle_,
                dut_->req_elem_first_o, int(dut_->req_piece_o), (unsigned long long)dut_->req_paddr_o,
                int(dut_->req_fault_o), int(dut_->req_skip_o), int(dut_->req_shared_o),
                dut_->req_offset_o);
  }
  unsigned id = dut_->req_rob_id_o;
  bool last = dut_->req_last_o;
  bool fault = dut_->req_fault_o;
  bool skip = dut_->req_skip_o;
  int reg_offset = int(dut_->req_reg_offset_o);
  if (reg_offset & 0x800) reg_offset -= 0x1000;
  if (id != in->id || bool(dut_->req_store_o) != in->store) fail("request id or direction");

  if (in->note_open >= 0) {
    // The body of the burst whose note went out last. The note takes no
    // rows, and the body takes those of the whole burst.
    const int index = in->note_open;
    const Burst& burst = in->bursts[size_t(index)];
    in->note_open = -1;
    const bool final_burst = index == int(in->bursts.size()) - 1;
    const int expect_row = int((in->first_row + burst.vbeat - in->first_beat) % kRows);
    if (reg_offset != burst.reg_offset || int(dut_->req_beats_m1_o) != burst.body_beats - 1 ||
        (!in->store && int(dut_->req_row_o) != expect_row) || last != final_burst) {
      std::snprintf(buf, sizeof buf, "body of burst %d: offset %d/%d beats %u/%d row %u/%d last %d",
                    index, reg_offset, burst.reg_offset, dut_->req_beats_m1_o + 1, burst.body_beats,
                    dut_->req_row_o, expect_row, int(last));
      fail(buf);
    }
    if (!in->relaxed) {
      if (burst.body_cause != 0) {
        count_.poison_body_faults++;
        if (!fault || skip || dut_->req_cause_o != burst.body_cause ||
            dut_->req_fault_elem_o != burst.body_elem) {
          std::snprintf(buf, sizeof buf, "body of burst %d: fault %d cause %u elem %u, want cause %u elem %u",
                        index, int(fault), dut_->req_cause_o, dut_->req_fault_elem_o, burst.body_cause,
                        burst.body_elem);
          fail(buf);
        }
      } else if (fault || skip || dut_->req_paddr_o != burst.body_paddr) {
        std::snprintf(buf, sizeof buf, "body of burst %d: fault %d skip %d pa %llx want %llx", index,
                      int(fault), int(skip), (unsigned long long)dut_->req_paddr_o,
                      (unsigned long long)burst.body_paddr);
        fail(buf);
      }
    }
    count_.poison_bodies++;
    if (in->base & 31) count_.poison_unaligned_bodies++;
    if (is_segment(*in)) count_.poison_segment_bodies++;
  } else if (in->fault_sent || in->dut_fault) {
    if (!last || !skip || fault) fail("only a final skip may follow a fault");
    count_.final_skips++;
  } else {
    // Unit-stride bursts are named by their offset, strided ones by their
    // first element piece
    const bool indexed = is_indexed(in->mop);
    bool strided = in->mop == kMopStrided || indexed;
    int key = strided ? 4 * int(dut_->req_elem_first_o) + int(dut_->req_piece_o) : reg_offset;
    if (strided && bool(dut_->req_upper_o) != (dut_->req_piece_o != 0)) fail("upper and piece disagree");
    int index = -1;
    for (size_t k = 0; k < in->bursts.size(); k++) {
      const Burst& burst = in->bursts[k];
      int burst_key = strided ? 4 * burst.elem_first + burst.piece : burst.reg_offset;
      if (burst_key == key) index = int(k);
    }
    if (index < 0) {
      std::snprintf(buf, sizeof buf, "request at offset %d element %u.%d matches no burst",
                    reg_offset, dut_->req_elem_first_o, int(dut_->req_piece_o));
      fail(buf);
      return;
    }
    Burst& burst = in->bursts[size_t(index)];
    if (burst.seen) fail("burst sent twice");
    burst.seen = true;
    if (burst.note) in->note_open = index;
    if (strided && reg_offset != 0) fail("strided request with a register offset");
    if (strided && burst.piece != 0) (indexed ? count_.index_split : count_.split_elems)++;
    if (burst.piece == 2) count_.three_pieces++;
    int order = strided ? index : reg_offset;
    if (order < in->last_offset) count_.out_of_order++;
    if (in->mop == kMopIdxOrd && order < in->last_offset) fail("ordered piece sent after a higher one");
    if (bool(dut_->req_shared_o) != burst.shared || int(dut_->req_offset_o) != burst.offset) {
      std::snprintf(buf, sizeof buf, "piece %d: shared %d/%d offset %u/%d", index,
                    int(dut_->req_shared_o), int(burst.shared), dut_->req_offset_o, burst.offset);
      fail(buf);
    }
    if (burst.shared) count_.shared++;
    in->last_offset = std::max(in->last_offset, order);
    bool final_burst = index == int(in->bursts.size()) - 1;
    int expect_row = int((in->first_row + burst.vbeat - in->first_beat) % kRows);
    bool row_checked = !in->store;
    if (indexed) {
      expect_row = (in->first_row + burst.row) % kRows;
      row_checked = !in->store && burst.row >= 0;
    }
    // A poisoned unit-stride burst is offered again after its fault, so the
    // fault is never last
    const bool expect_last = final_burst && !burst.poisoned;
    if (int(dut_->req_beats_m1_o) != burst.beats - 1 ||
        (row_checked && int(dut_->req_row_o) != expect_row) || last != expect_last) {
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
        if (is_segment(*in) && burst.fault_elem > unsigned(in->vstart)) count_.segment_traps++;
        if (burst.cause == kCauseHwError) count_.poison++;
        if (burst.index_poison) count_.index_poison++;
        if (burst.cause == kCauseLoadPage || burst.cause == kCauseStorePage) count_.page_faults++;
        if (burst.cause == kCauseLoadAccess || burst.cause == kCauseStoreAccess) count_.access_faults++;
      } else if (burst.skip) {
        if (!skip || fault) fail("expected a skip request");
        count_.skips++;
        if (is_segment(*in) && in->masked) count_.segment_skips++;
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
    if (!in->relaxed) {
      int limit = in->fault_index >= 0 ? in->fault_index : int(in->bursts.size());
      for (int k = 0; k < limit; k++) {
        if (!in->bursts[size_t(k)].seen) fail("instruction ended with a burst below the fault unsent");
      }
      if (in->fault_index >= 0 && !in->fault_sent) fail("instruction ended without its fault");
    }
    int rows = in->store ? 0 : in->row_count;
    // Indexed pieces past a fault take no row
    bool fewer = is_indexed(in->mop) && (in->fault_index >= 0 || in->dut_fault);
    if (fewer ? in->allocated > rows : in->allocated != rows) {
      std::snprintf(buf, sizeof buf, "rows allocated %d, header promised %d", in->allocated, rows);
      fail(buf);
    }
    in->done = true;
    count_.instrs++;
    (in->store ? count_.stores : count_.loads)++;
    if (in->masked) count_.masked++;
    if (in->mop == kMopStrided) count_.strided++;
    if (in->mop == kMopStrided && in->stride_x0) count_.stride_x0++;
    if (in->mop == kMopStrided && !in->stride_x0 && in->stride < seg_bytes(*in) &&
        in->stride > -seg_bytes(*in) && in->vl - in->vstart > 1)
      count_.overlap++;
    if (is_indexed(in->mop)) (in->mop == kMopIdxOrd ? count_.ordered : count_.indexed)++;
    if (is_indexed(in->mop) && !in->store && in->allocated > kRows) count_.long_gathers++;
    if (is_segment(*in)) {
      count_.segments[in->mop == kMopUnit ? 0 : (in->mop == kMopStrided ? 1 : 2)]++;
      if (in->kind == kKindFaultFirst) count_.segment_ff++;
      count_.segment_nf[in->nf]++;
      if (in->masked) count_.segment_masked++;
      if (in->vstart != 0) count_.segment_resumed++;
      if (!(in->emul & 4) && emul_regs(in->emul) * (in->nf + 1) == 8) count_.segment_full++;
      if (is_indexed(in->mop) && (in->index_emul & 4)) count_.segment_frac_index++;
    }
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
    dut.uop_stride_x0_i = in.stride_x0;
    dut.uop_v0_preg_i = unsigned(in.v0_preg);
    dut.uop_vd_preg_i = 0x123456789abull;
    dut.uop_index_eew_i = unsigned(in.index_eew);
    dut.uop_index_emul_i = unsigned(in.index_emul);
    uint64_t index_pregs = 0;
    for (int k = 0; k < 8; k++) index_pregs |= uint64_t(in.index_preg[size_t(k)]) << (6 * k);
    dut.uop_index_preg_i = index_pregs;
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
    slot_responses_[size_t(mmu_[pick].slot & 1)]++;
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
  if (kill_all_) {
    flush = true;
    flush_all = true;
    dut.flush_valid_i = 1;
    dut.flush_all_i = 1;
    kill_all_ = false;
  } else if (!directed_ && int(rng_() % 1000) < flush_per_mille_) {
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

  // The memory engines take and drop a transfer of a flushed instruction
  unsigned xfer_id = dut.lsu_is_insn_o ? dut.hdr_rob_id_o : dut.req_rob_id_o;
  bool xfer_flushed = dut.lsu_valid_o && flush && flush_hits(flush_all, flush_id, xfer_id);
  if (xfer_flushed && !dut.lsu_ready_i) {
    dut.lsu_ready_i = 1;
    dut.eval();
  }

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
      if (trace_ && is_indexed(in.mop)) {
        for (const auto& burst : in.bursts) {
          std::printf("  piece %d.%d va %llx skip %d shared %d fault %d\n", burst.elem_first,
                      burst.piece, (unsigned long long)burst.vaddr, int(burst.skip),
                      int(burst.shared), int(burst.fault));
        }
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
    int index_reg = -1;
    if (cur && is_indexed(cur->mop) && !matches) {
      for (int k = 0; k < 8; k++) {
        if (cur->index_preg[size_t(k)] == int(dut.rd_preg_o)) index_reg = k;
      }
    }
    // A read granted in a flush cycle may belong to the purged instruction
    if (!matches && index_reg < 0 && !flush) {
      fail("VRF read of a register other than v0 or the index group of the current instruction");
    }
    if (trace_) {
      std::printf("%ld: vrf read preg %u beat %u mask %d index register %d\n", cycle_,
                  dut.rd_preg_o, dut.rd_beat_o, int(matches), index_reg);
    }
    if (index_reg >= 0) {
      // Group byte b holds byte b mod 2^eew of index b >> eew
      const int beat = 2 * index_reg + int(dut.rd_beat_o);
      const int width = 1 << cur->index_eew;
      for (int w = 0; w < 8; w++) {
        uint32_t word = 0;
        for (int byte = 0; byte < 4; byte++) {
          const int b = beat * 32 + w * 4 + byte;
          const int elem = b >> cur->index_eew;
          if (elem < 512) word |= uint32_t((cur->index[size_t(elem)] >> (8 * (b % width))) & 0xff) << (8 * byte);
        }
        pending.data[size_t(w)] = word;
      }
      pending.poison = unsigned((cur->index_poison >> (4 * beat)) & 0xf);
    }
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
    if (int(dut.mmu_req_slot_o) >= kTlbMisses) fail("MMU request on a slot that does not exist");
    if (mmu_.size() >= size_t(kTlbMisses)) fail("more MMU misses outstanding than miss slots");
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
  // A transfer left waiting in a cycle without a flush must still be
  // offered, unchanged, in the next cycle, flush or not
  if (held_) {
    if (xfer_flushed) count_.flushed_waiting++;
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
  held_ = dut.lsu_valid_o && !dut.lsu_ready_i && !flush;
  held_fields_ = fields;

  if (dut.lsu_valid_o && dut.lsu_ready_i) {
    idle_cycles_ = 0;
    if (xfer_flushed) {
      count_.flushed_taken++;
    } else if (dut.lsu_is_insn_o) {
      on_header();
    } else {
      on_request();
    }
  }

  if (dut.row_alloc_valid_o) {
    Instr* cur = nullptr;
    for (auto& in : live_) {
      if (in.accepted && !in.flushed && in.header_seen && !in.store) cur = &in;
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

  // The memory engine frees rows of finished loads at its own pace, and the
  // rows of a strided or indexed load as its read-out passes them
  long done_rows = tail_;
  for (const auto& in : live_) {
    bool streamed = in.mop != kMopUnit && in.nf == 0;
    if (in.accepted && !in.done && !in.flushed && in.first_row_abs >= 0 && !streamed)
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

// A kill-all while a load's header or burst waits on a stalled channel. The
// transfer must stay offered in the kill cycle, where the memory engines
// take and drop it, and the next load must run normally.
bool Bench::directed_kill_waiting(bool header) {
  directed_ = true;
  mmu_ready_pct_ = 100;
  gnt_pct_ = 100;
  mmu_max_latency_ = 5;
  drain_max_ = 64;
  const long before = count_.flushed_waiting;
  chan_ready_pct_ = header ? 0 : 100;
  stream_.push_back(make_bandwidth(kRegion2M + 0x1000));
  next_id_ = (next_id_ + 1) & 0x3f;
  int waited = 0;
  for (int k = 0; k < 200 && waited < 3; k++) {
    step();
    Instr* cur = open_instr();
    if (!header && cur && cur->header_seen) chan_ready_pct_ = 0;
    if (held_ && bool(dut_->lsu_is_insn_o) == header) waited++;
  }
  if (waited < 3) fail("directed kill: no transfer waiting on the channel");
  kill_all_ = true;
  step();
  if (count_.flushed_waiting == before) fail("directed kill: kill-all missed the waiting transfer");

  chan_ready_pct_ = 100;
  stream_.push_back(make_bandwidth(kRegion2M + 0x2000));
  next_id_ = (next_id_ + 1) & 0x3f;
  const long instrs = count_.instrs;
  for (int k = 0; k < 200 && count_.instrs == instrs; k++) step();
  if (count_.instrs == instrs) fail("directed kill: the next load did not finish");
  directed_ = false;
  chan_ready_pct_ = 85;
  mmu_ready_pct_ = 70;
  gnt_pct_ = 70;
  mmu_max_latency_ = 20;
  drain_max_ = 2;
  std::printf("kill-all with a waiting %s: %s\n", header ? "header" : "burst",
              errors_ ? "FAIL" : "held and dropped");
  return errors_ == 0;
}

// Back-to-back vluxei64 at SEW 64 and LMUL 8 with indices uniform over
// 1 MiB of one warm 2 MiB page: the address unit must send one element per
// cycle, so every instruction of 64 elements takes about 64 cycles
bool Bench::directed_gather_rate() {
  directed_ = true;
  chan_ready_pct_ = 100;
  mmu_ready_pct_ = 100;
  gnt_pct_ = 100;
  mmu_max_latency_ = 5;
  drain_max_ = 64;
  constexpr int kCount = 16;
  const long instrs = count_.instrs;
  for (int k = 0; k < kCount; k++) {
    Instr in;
    in.id = next_id_;
    in.mop = kMopIdxUnord;
    in.eew = 3;
    in.emul = 3;
    in.index_eew = 3;
    in.index_emul = 3;
    in.vl = 64;
    in.base = kRegion2M;
    for (int e = 0; e < 64; e++) in.index[size_t(e)] = (rng_() % (1u << 17)) * 8;
    for (int r = 0; r < 8; r++) in.index_preg[size_t(r)] = 8 + r;
    in.v0_preg = 0;
    stream_.push_back(in);
    next_id_ = (next_id_ + 1) & 0x3f;
  }
  long start = cycle_;
  while ((!stream_.empty() || open_instr()) && idle_cycles_ < 2000) step();
  const double rate = double(64 * kCount) / double(cycle_ - start);
  std::printf("gather: %.3f elements per cycle over %d vluxei64 of 64 elements\n", rate, kCount);
  if (count_.instrs - instrs != kCount) fail("gather rate: not every gather finished");
  if (rate < 0.9) fail("gather rate below 0.9 elements per cycle");
  directed_ = false;
  chan_ready_pct_ = 85;
  mmu_ready_pct_ = 70;
  gnt_pct_ = 70;
  mmu_max_latency_ = 20;
  drain_max_ = 2;
  return errors_ == 0;
}

// Strided loads and stores whose elements overlap, or whose stride is too
// large for the header's seven stride bits. Without rs2 = x0 every element
// piece must reach memory as a request of its own, so the count is taken
// from the addresses alone. With rs2 = x0 and a zero stride the elements of
// one block may go as one request.
bool Bench::directed_overlap() {
  directed_ = true;
  chan_ready_pct_ = 100;
  mmu_ready_pct_ = 100;
  gnt_pct_ = 100;
  mmu_max_latency_ = 5;
  drain_max_ = 64;
  struct Case {
    int eew;
    int nf;
    int vl;
    int64_t stride;
    bool x0;
    uint64_t offset;
  };
  static const Case kCases[] = {
      {3, 0, 8, 0, false, 0x40},  {3, 0, 8, 0, true, 0x40},     {2, 0, 16, 2, false, 0x3c},
      {3, 0, 12, -3, false, 0x100}, {0, 0, 40, 0, false, 0x21}, {1, 2, 10, 4, false, 0x1b},
      {3, 7, 8, 70, false, 0x1d},   {3, 7, 8, -67, false, 0x400}};
  int checked = 0;
  for (const bool store : {false, true}) {
    for (const Case& item : kCases) {
      Instr in;
      in.id = next_id_;
      in.store = store;
      in.mop = kMopStrided;
      in.eew = item.eew;
      in.nf = item.nf;
      in.vl = item.vl;
      in.base = kRegion2M + item.offset;
      in.stride = item.stride;
      in.stride_x0 = item.x0;
      const int size = seg_bytes(in);
      int expect = 0;
      for (int e = 0; e < in.vl; e++) {
        expect += seg_pieces(in.base + uint64_t(in.stride) * uint64_t(e), size);
      }
      if (item.x0) expect = 1;
      stream_.push_back(in);
      next_id_ = (next_id_ + 1) & 0x3f;
      const long instrs = count_.instrs;
      for (int k = 0; k < 500 && count_.instrs == instrs; k++) step();
      const Instr* done = nullptr;
      for (const auto& item_in : live_) {
        if (item_in.id == in.id && item_in.done) done = &item_in;
      }
      char buf[200];
      if (!done) {
        std::snprintf(buf, sizeof buf, "overlap: %s stride %lld did not finish",
                      store ? "store" : "load", (long long)in.stride);
        fail(buf);
      } else if (done->requests != expect) {
        std::snprintf(buf, sizeof buf, "overlap: %s eew %d stride %lld%s sent %d requests, want %d",
                      store ? "store" : "load", in.eew, (long long)in.stride,
                      item.x0 ? " (x0)" : "", done->requests, expect);
        fail(buf);
      }
      checked++;
    }
  }
  std::printf("overlapping strides: %d loads and stores, %s\n", checked,
              errors_ ? "FAIL" : "one request per element piece, one per block with x0");
  directed_ = false;
  chan_ready_pct_ = 85;
  mmu_ready_pct_ = 70;
  gnt_pct_ = 70;
  mmu_max_latency_ = 20;
  drain_max_ = 2;
  return errors_ == 0;
}

// Accesses above 2^57, where the virtual page number fills all 52 bits. The
// unit must send every VPN bit to the MMU, fill the TLB with it and keep
// each response on the slot of its request. Gathers reach the pages through
// the base and through the index, loads and stores alike, and one scatter
// has an element on an unmapped page above 2^63, which the MMU faults.
bool Bench::directed_high_pages() {
  directed_ = true;
  chan_ready_pct_ = 100;
  mmu_ready_pct_ = 100;
  gnt_pct_ = 100;
  mmu_max_latency_ = 20;
  drain_max_ = 64;
  table_.randomize(rng_, true);
  flush_tlb_ = true;
  const std::array<long, 2> responses = slot_responses_;
  const long faults = count_.page_faults;
  const long instrs = count_.instrs;
  constexpr uint64_t kUnmapped = 0x8000000000003000ull;
  constexpr int kCount = 12;
  for (int k = 0; k < kCount; k++) {
    Instr in;
    in.id = next_id_;
    in.store = (k % 3) == 1;
    in.eew = 3;
    in.vl = 8;
    if (k % 4 == 3) {
      in.base = kRegionHigh + 4096ull * unsigned(rand_range(0, kPagesHigh - 2)) + 4096 - 24;
    } else {
      in.mop = kMopIdxUnord;
      in.index_eew = 3;
      const bool from_index = (k % 2) == 0;
      in.base = from_index ? 0 : kRegionHigh;
      for (int e = 0; e < in.vl; e++) {
        const uint64_t offset = uint64_t(rand_range(0, kPagesHigh * 4096 - 8)) & ~7ull;
        in.index[size_t(e)] = from_index ? kRegionHigh + offset : offset;
      }
      if (k == kCount - 2) in.index[5] = kUnmapped;
      for (int r = 0; r < 8; r++) in.index_preg[size_t(r)] = 16 + r;
    }
    stream_.push_back(in);
    next_id_ = (next_id_ + 1) & 0x3f;
  }
  while ((!stream_.empty() || open_instr()) && idle_cycles_ < 2000) step();
  const long slot0 = slot_responses_[0] - responses[0];
  const long slot1 = slot_responses_[1] - responses[1];
  std::printf("high pages: %ld instructions, MMU responses %ld on slot 0 and %ld on slot 1\n",
              count_.instrs - instrs, slot0, slot1);
  if (count_.instrs - instrs != kCount) fail("high pages: not every access finished");
  if (slot0 == 0 || (kTlbMisses > 1 && slot1 == 0)) fail("high pages: a miss slot was never used");
  if (count_.page_faults == faults) fail("high pages: the unmapped page did not fault");
  directed_ = false;
  chan_ready_pct_ = 85;
  mmu_ready_pct_ = 70;
  gnt_pct_ = 70;
  mmu_max_latency_ = 20;
  drain_max_ = 2;
  return errors_ == 0;
}

// Masked unit-stride loads and stores with one poisoned v0 word in the
// middle of a burst: vle8.v and vse8.v at LMUL 8 and vl 512, unaligned
// bases, SEW 16, and segments of two and three fields. Every case has clean
// active elements below the poisoned word in the burst that holds the
// word's first element, so each must send a note and a body. In the last
// case that burst is the first on a page that faults, so the body itself
// faults at its lowest active element.
bool Bench::directed_poison_mask() {
  directed_ = true;
  chan_ready_pct_ = 100;
  mmu_ready_pct_ = 100;
  gnt_pct_ = 100;
  mmu_max_latency_ = 5;
  drain_max_ = 64;
  table_.randomize(rng_, true);
  flush_tlb_ = true;
  struct Case {
    bool store;
    int eew;
    int nf;
    int vl;
    int word;
    uint64_t base;
  };
  constexpr int kFaultPage = 5;
  table_.small[kFaultPage].fault = kMmuPage;
  static const Case kCases[] = {
      {false, 0, 0, 512, 5, kRegion2M + 0x100},  {true, 0, 0, 512, 5, kRegion2M + 0x1000},
      {false, 0, 0, 512, 3, kRegion2M + 0x2005}, {true, 0, 0, 512, 1, kRegion2M + 0x301f},
      {false, 1, 0, 256, 2, kRegion2M + 0x4040}, {true, 1, 0, 256, 3, kRegion2M + 0x5011},
      {false, 0, 1, 256, 2, kRegion2M + 0x6010}, {true, 0, 1, 256, 3, kRegion2M + 0x7009},
      {false, 0, 2, 128, 1, kRegion2M + 0x8000},
      {false, 0, 0, 512, 5, kRegion4K + 4096 * kFaultPage - 256}};
  const long bodies = count_.poison_bodies;
  const long body_faults = count_.poison_body_faults;
  int sent = 0;
  for (const Case& item : kCases) {
    Instr in;
    in.id = next_id_;
    in.store = item.store;
    in.eew = item.eew;
    in.emul = item.nf == 0 ? 3 : (item.nf == 1 ? 2 : 1);
    in.nf = item.nf;
    in.vl = item.vl;
    in.masked = true;
    for (auto& bit : in.mask) bit = uint8_t(rng_() & 1);
    // The element below the word is active, so the burst holding the word's
    // first element always has a clean active element below it
    in.mask[size_t(64 * item.word - 1)] = 1;
    in.poison = uint8_t(1u << item.word);
    in.v0_preg = 0;
    in.base = item.base;
    stream_.push_back(in);
    next_id_ = (next_id_ + 1) & 0x3f;
    const long instrs = count_.instrs;
    for (int k = 0; k < 1000 && count_.instrs == instrs; k++) step();
    if (count_.instrs == instrs) fail("poisoned mask: an access did not finish");
    sent++;
  }
  const long seen = count_.poison_bodies - bodies;
  std::printf("poisoned mask words: %d accesses, %ld notes with a body, %s\n", sent, seen,
              errors_ ? "FAIL" : "faults at the word's first element");
  if (seen != sent) fail("poisoned mask: an access sent no body below its fault");
  if (count_.poison_body_faults == body_faults) fail("poisoned mask: the body did not fault");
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
  directed_kill_waiting(true);
  directed_kill_waiting(false);
  directed_gather_rate();
  directed_overlap();
  directed_high_pages();
  directed_poison_mask();
  random_phase();

  std::printf(
      "instrs %ld (loads %ld stores %ld masked %ld) skips %ld final skips %ld\n"
      "faults: poison %ld page %ld access %ld; mmu requests %ld, out of order %ld, large pages %ld\n"
      "flushes %ld (current %ld), remaps %ld, strided %ld (split elements %ld)\n"
      "indexed %ld, ordered %ld, shared pieces %ld, poisoned indices %ld, split %ld, long %ld\n"
      "segments: unit %ld strided %ld indexed %ld ff %ld, third-block pieces %ld\n"
      "segments by nf 1..7: %ld %ld %ld %ld %ld %ld %ld; masked %ld (skips %ld), traps past vstart %ld,\n"
      "  resumed %ld, eight registers %ld, fractional index EMUL %ld\n"
      "poisoned bursts with a body %ld (unaligned %ld, segments %ld, body faults %ld)\n",
      count_.instrs, count_.loads, count_.stores, count_.masked, count_.skips,
      count_.final_skips, count_.poison, count_.page_faults, count_.access_faults,
      count_.mmu_requests, count_.out_of_order, count_.large_pages, count_.flushes,
      count_.flush_cur, count_.remaps, count_.strided, count_.split_elems, count_.indexed,
      count_.ordered, count_.shared, count_.index_poison, count_.index_split, count_.long_gathers,
      count_.segments[0], count_.segments[1], count_.segments[2], count_.segment_ff,
      count_.three_pieces, count_.segment_nf[1], count_.segment_nf[2], count_.segment_nf[3],
      count_.segment_nf[4], count_.segment_nf[5], count_.segment_nf[6], count_.segment_nf[7],
      count_.segment_masked, count_.segment_skips, count_.segment_traps, count_.segment_resumed,
      count_.segment_full, count_.segment_frac_index, count_.poison_bodies,
      count_.poison_unaligned_bodies, count_.poison_segment_bodies, count_.poison_body_faults);

  // A run that never reached a case has not tested it
  const std::pair<const char*, long> needed[] = {
      {"loads", count_.loads},          {"stores", count_.stores},
      {"masked", count_.masked},        {"skips", count_.skips},
      {"poison faults", count_.poison}, {"page faults", count_.page_faults},
      {"access faults", count_.access_faults}, {"out-of-order bursts", count_.out_of_order},
      {"flushes of a live instruction", count_.flush_cur}, {"remaps", count_.remaps},
      {"unit-stride segments", count_.segments[0]}, {"strided segments", count_.segments[1]},
      {"indexed segments", count_.segments[2]}, {"segment fault-only-first", count_.segment_ff},
      {"pieces in a third block", count_.three_pieces}, {"final skips", count_.final_skips},
      {"strided instructions", count_.strided}, {"split strided elements", count_.split_elems},
      {"flushed transfers taken", count_.flushed_taken},
      {"unordered indexed instructions", count_.indexed}, {"ordered indexed instructions", count_.ordered},
      {"shared gather pieces", count_.shared}, {"poisoned indices", count_.index_poison},
      {"split indexed elements", count_.index_split},
      {"gathers of more than 64 rows", count_.long_gathers},
      {"flushes of a waiting transfer", count_.flushed_waiting},
      {"overlapping strided elements", count_.overlap}, {"strided with rs2 = x0", count_.stride_x0},
      {"segments of two fields", count_.segment_nf[1]}, {"segments of three fields", count_.segment_nf[2]},
      {"segments of four fields", count_.segment_nf[3]}, {"segments of five fields", count_.segment_nf[4]},
      {"segments of six fields", count_.segment_nf[5]}, {"segments of seven fields", count_.segment_nf[6]},
      {"segments of eight fields", count_.segment_nf[7]}, {"masked segments", count_.segment_masked},
      {"masked-off segment requests", count_.segment_skips},
      {"segment traps past vstart", count_.segment_traps},
      {"resumed segments", count_.segment_resumed},
      {"segments of eight registers", count_.segment_full},
      {"indexed segments of fractional index EMUL", count_.segment_frac_index},
      {"poisoned bursts with a body", count_.poison_bodies},
      {"unaligned poisoned bursts with a body", count_.poison_unaligned_bodies},
      {"poisoned segment bursts with a body", count_.poison_segment_bodies}};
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

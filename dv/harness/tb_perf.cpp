// ============================================================================
// tb_perf.cpp
// FMA chain, gather and outstanding-read target tests
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "ncv_encode.h"
#include "tb_harness.h"
#include "tb_tests.h"
#include "tb_vpi.h"

namespace tb {

using namespace ncv::enc;

namespace {

// ----------------------------------------------------------------------------
// Address map
// ----------------------------------------------------------------------------

// One 2 MiB page holds the gather table (lower 1 MiB), index vectors and
// operands, so a single TLB entry covers every access in the window
constexpr uint64_t kPage       = 0xa0000000ull;
constexpr uint64_t kPageBytes  = 2ull << 20;
constexpr uint64_t kTableBytes = 1ull << 20;
constexpr uint64_t kIndexBase  = kPage + kTableBytes;
constexpr uint64_t kOperands   = kPage + kTableBytes + 0x80000;
constexpr uint64_t kScratch    = 0x90000000ull;
constexpr uint64_t kGroupBytes = 512;  // one LMUL 8 group at VLEN 512

constexpr unsigned kElements    = 64;    // SEW 64, LMUL 8
constexpr unsigned kFmaCount    = 40;
constexpr unsigned kGatherCount = 16;
constexpr unsigned kVfmacc      = 0x2c;

constexpr double kFmaTarget    = 0.90;
constexpr double kGatherTarget = 0.75;

ncv::Request make_m8(uint32_t insn, uint64_t rs1 = 0) {
  ncv::Request r;
  r.insn  = insn;
  r.vtype = ncv::Vtype::make(64, 3, false, false);
  r.vl    = kElements;
  r.rs1   = rs1;
  return r;
}

// Fixed 40-cycle memory without backpressure, same-cycle commit
void target_setup(Harness &h) {
  h.axi.fixed              = true;
  h.axi.fixed_latency      = 40;
  h.host.dispatch_gap      = 0.0;
  h.host.cmpl_ready        = 1.0;
  h.host.commit_same_cycle = 1.0;
  h.host.commit_max_delay  = 1;
  h.mmu.req_ready          = 1.0;
  h.mmu.min_latency        = 1;
  h.mmu.max_latency        = 1;
  h.pages.map(kPage, kPage, kPageBytes, PAGE_2M);
  h.pages.map(kScratch, kScratch, 8192, PAGE_4K);
}

void preload_words(Harness &h, uint64_t vaddr, const std::vector<uint64_t> &words) {
  std::vector<uint8_t> bytes(8 * words.size());
  for (size_t k = 0; k < words.size(); k++)
    for (unsigned b = 0; b < 8; b++) bytes[8 * k + b] = uint8_t(words[k] >> (8 * b));
  h.preload(vaddr, bytes);
}

void store_group(Harness &h, unsigned reg, uint64_t vaddr) {
  h.program.push_back({make_m8(store_whole(reg, 10, 8), vaddr)});
}

bool start(Harness &h) {
  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Register file watch
// ----------------------------------------------------------------------------

// Records the cycle in which each awaited 64-bit value first sits in a lane
// word of the register file. The values must be unique and absent from the
// file beforehand.
class VrfWatch {
 public:
  explicit VrfWatch(const VrfMacros &vrf) : vrf_(vrf) {}

  void await(const std::vector<uint64_t> &values) {
    slots_.clear();
    for (size_t k = 0; k < values.size(); k++) slots_[values[k]] = k;
    written_.assign(values.size(), 0);
    seen_ = 0;
  }

  bool unique(size_t count) const { return slots_.size() == count; }

  // Called before the edge of cycle c, so a hit was written at the edge of c - 1
  void sample(uint64_t cycle) {
    if (seen_ == written_.size()) return;
    for (unsigned preg = 0; preg < VrfMacros::kPregs; preg++)
      for (unsigned beat = 0; beat < VrfMacros::kBeats; beat++)
        for (unsigned lane = 0; lane < VrfMacros::kLanes; lane++) {
          auto it = slots_.find(vrf_.read(preg, beat, lane).data);
          if (it == slots_.end() || written_[it->second]) continue;
          written_[it->second] = cycle - 1;
          seen_++;
        }
  }

  size_t   missing() const { return written_.size() - seen_; }
  uint64_t last() const {
    uint64_t cycle = 0;
    for (uint64_t value : written_) cycle = std::max(cycle, value);
    return cycle;
  }

 private:
  const VrfMacros                     &vrf_;
  std::unordered_map<uint64_t, size_t> slots_;
  std::vector<uint64_t>                written_;
  size_t                               seen_ = 0;
};

bool open_vrf(Harness &h, VrfMacros &vrf) {
  std::string error = vrf.open();
  if (!error.empty()) h.checker.fail(0, error);
  return error.empty();
}

// The model's memory is never touched by the FMA reference run
class NoMemory : public ncv::Memory {
 public:
  unsigned check(uint64_t, unsigned, bool) override { return ncv::CAUSE_LOAD_ACCESS; }
  uint8_t  read8(uint64_t) override { return 0; }
  void     write8(uint64_t, uint8_t) override {}
};

double random_double(Rng &rng, double low, double high) {
  double unit = double(rng.next() >> 11) * (1.0 / 9007199254740992.0);
  return low + (high - low) * unit;
}

uint64_t bits_of(double value) {
  uint64_t bits = 0;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

}  // namespace

// ----------------------------------------------------------------------------
// Dependent FMA chain
// ----------------------------------------------------------------------------

// kFmaCount vfmacc.vv v0, v8, v16 at SEW 64 and LMUL 8, each accumulating
// into the group the previous one wrote. The window runs from the first
// FMA's dispatch to the VRF write of the last result word. The final
// accumulator values come from a private run of the reference model and are
// found in the register file macros as they are written.
bool test_fma_chain(Harness &h) {
  VrfMacros vrf;
  if (!open_vrf(h, vrf)) return false;
  target_setup(h);

  // Operands
  std::vector<uint64_t> accumulator(kElements);
  std::vector<uint64_t> multiplier(kElements);
  std::vector<uint64_t> multiplicand(kElements);
  for (unsigned k = 0; k < kElements; k++) {
    accumulator[k]  = bits_of(random_double(h.rng, -1.0, 1.0));
    multiplier[k]   = bits_of(random_double(h.rng, 0.5, 2.0) * (h.rng.chance(0.5) ? -1 : 1));
    multiplicand[k] = bits_of(random_double(h.rng, 0.5, 2.0));
  }
  preload_words(h, kOperands, accumulator);
  preload_words(h, kOperands + kGroupBytes, multiplier);
  preload_words(h, kOperands + 2 * kGroupBytes, multiplicand);
  h.program.push_back({make_m8(load(64, 0, 10), kOperands)});
  h.program.push_back({make_m8(load(64, 8, 10), kOperands + kGroupBytes)});
  h.program.push_back({make_m8(load(64, 16, 10), kOperands + 2 * kGroupBytes)});

  // Expected final accumulator
  ncv::Model reference;
  NoMemory   no_memory;
  for (unsigned k = 0; k < kElements; k++) {
    reference.set_element(0, 64, k, accumulator[k]);
    reference.set_element(8, 64, k, multiplier[k]);
    reference.set_element(16, 64, k, multiplicand[k]);
  }
  ncv::Request fma = make_m8(opv(kVfmacc, FVV, 0, 16, 8));
  for (unsigned k = 0; k < kFmaCount; k++) {
    ncv::Completion completion = reference.execute(fma, no_memory);
    h.checker.expect(!completion.exception && completion.modeled, 0,
                     "reference model rejects vfmacc.vv: " + completion.reason);
  }
  std::vector<uint64_t> final_values(kElements);
  for (unsigned k = 0; k < kElements; k++) final_values[k] = reference.element(0, 64, k);
  VrfWatch watch(vrf);
  watch.await(final_values);
  h.checker.expect(watch.unique(kElements), 0, "final accumulator words are not unique");

  // Operand loads, outside the window
  if (!start(h)) return false;
  h.run_until_done();
  if (h.checker.failed()) return false;

  // Chain
  size_t first = h.program.size();
  for (unsigned k = 0; k < kFmaCount; k++) h.program.push_back({fma});
  size_t last = h.program.size() - 1;
  h.on_sample = [&]() {
    if (h.dispatch_cycles.size() > first) watch.sample(h.cycle());
  };
  h.run_until_done();
  h.on_sample = nullptr;
  if (h.checker.failed()) return false;

  // Figure
  h.checker.expect(watch.missing() == 0, h.cycle(),
                   std::to_string(watch.missing()) +
                       " final accumulator words never seen in the VRF");
  uint64_t dispatch = h.dispatch_cycles[first];
  uint64_t window   = watch.missing() == 0 ? watch.last() - dispatch + 1 : 0;
  uint64_t to_cmpl  = h.cmpl_cycles[last] - dispatch + 1;
  double   fmas     = double(kFmaCount) * kElements;
  double   rate     = window ? fmas / (4.0 * double(window)) : 0.0;
  std::printf("TARGET vfmacc.vv chain, %u at LMUL 8: %llu cycles, %.1f%% of 4 FP64 FMA/cycle "
              "(target >= %.0f%%)\n",
              kFmaCount, (unsigned long long)window, 100.0 * rate, 100.0 * kFmaTarget);
  std::printf("       first dispatch at cycle %llu, last VRF write at cycle %llu, last completion "
              "at cycle %llu (%.1f%% to completion)\n",
              (unsigned long long)dispatch, (unsigned long long)watch.last(),
              (unsigned long long)h.cmpl_cycles[last], 100.0 * fmas / (4.0 * double(to_cmpl)));

  std::vector<uint64_t> spacing;
  for (size_t k = first + 1; k <= last; k++)
    spacing.push_back(h.cmpl_cycles[k] - h.cmpl_cycles[k - 1]);
  std::nth_element(spacing.begin(), spacing.begin() + spacing.size() / 2, spacing.end());
  std::printf("       median completion spacing %llu cycles per vfmacc.vv (16 at four FMAs per "
              "cycle)\n",
              (unsigned long long)spacing[spacing.size() / 2]);

  // Register values through memory
  for (unsigned reg = 0; reg < 32; reg += 8) store_group(h, reg, kScratch + reg * 64);
  h.run_until_done();
  if (!h.checker.failed()) h.final_checks();
  h.checker.expect(rate >= kFmaTarget, h.cycle(), "vfmacc.vv chain below 90% of 4 FMA/cycle");
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Indexed gather
// ----------------------------------------------------------------------------

namespace {

struct GatherPhase {
  std::vector<std::vector<uint64_t>> offsets;  // per gather, byte offsets
  std::vector<uint64_t>              values;   // every gathered word
};

// Distinct 8-byte aligned offsets uniform over the table, each table word
// random, so every gathered word is unique
GatherPhase draw_phase(Harness &h, unsigned gathers, std::unordered_set<uint64_t> &used_offsets,
                       std::unordered_set<uint64_t> &used_values) {
  GatherPhase phase;
  phase.offsets.resize(gathers);
  for (auto &gather : phase.offsets) {
    while (gather.size() < kElements) {
      uint64_t offset = 8 * h.rng.below(kTableBytes / 8);
      if (!used_offsets.insert(offset).second) continue;
      uint64_t value = h.rng.next();
      while (!used_values.insert(value).second) value = h.rng.next();
      preload_words(h, kPage + offset, {value});
      gather.push_back(offset);
      phase.values.push_back(value);
    }
  }
  return phase;
}

uint64_t index_address(unsigned phase, unsigned gather) {
  return kIndexBase + (phase * kGatherCount + gather) * kGroupBytes;
}

uint32_t vluxei64(unsigned vd, unsigned index_reg) {
  return load(64, vd, 10, INDEX_UNORD, index_reg);
}

struct Window {
  uint64_t cycles = 0;
  double   rate   = 0.0;
};

// Runs the program from index first on, with the watch sampling from the
// dispatch of first on
Window run_phase(Harness &h, VrfWatch &watch, size_t first, const char *name) {
  h.on_sample = [&]() {
    if (h.dispatch_cycles.size() > first) watch.sample(h.cycle());
  };
  h.run_until_done();
  h.on_sample = nullptr;
  Window window;
  if (h.checker.failed()) return window;
  h.checker.expect(watch.missing() == 0, h.cycle(),
                   std::string(name) + ": " + std::to_string(watch.missing()) +
                       " gathered words never seen in the VRF");
  if (watch.missing() == 0) {
    window.cycles = watch.last() - h.dispatch_cycles[first] + 1;
    window.rate   = double(kGatherCount * kElements) / double(window.cycles);
  }
  std::printf("       %s: first dispatch at cycle %llu, last VRF write at cycle %llu, last "
              "completion at cycle %llu\n",
              name, (unsigned long long)h.dispatch_cycles[first], (unsigned long long)watch.last(),
              (unsigned long long)h.cmpl_cycles.back());
  return window;
}

}  // namespace

// vluxei64.v at SEW 64 and LMUL 8 over a 1 MiB table in one 2 MiB page.
// The scheduled loop keeps three index groups (v8, v16, v24) loaded two
// gathers ahead, and the simple loop loads v8 right before each gather. Both
// windows run from the first dispatch of the loop to the VRF write of the
// last gathered word.
bool test_gather(Harness &h) {
  VrfMacros vrf;
  if (!open_vrf(h, vrf)) return false;
  target_setup(h);

  // Phases 0 and 1 are the two loops, phase 2 a single probe gather
  std::unordered_set<uint64_t> used_offsets;
  std::unordered_set<uint64_t> used_values;
  GatherPhase phases[3];
  for (unsigned p = 0; p < 3; p++) {
    phases[p] = draw_phase(h, p == 2 ? 1 : kGatherCount, used_offsets, used_values);
    for (unsigned g = 0; g < phases[p].offsets.size(); g++)
      preload_words(h, index_address(p, g), phases[p].offsets[g]);
  }

  // One gather on its own. The model traps what the not-built list names,
  // so a matching cause 2 passes the compare and is caught here instead.
  size_t probe = h.program.size() + 1;
  bool   executed = false;
  h.program.push_back({make_m8(load(64, 8, 10), index_address(2, 0))});
  h.program.push_back({make_m8(vluxei64(0, 8), kPage)});
  store_group(h, 0, kScratch + 512);
  h.after_commit = [&](size_t prog, const ncv::Completion &) { executed |= prog == probe; };
  if (!start(h)) return false;
  h.run_until_done();
  h.after_commit = nullptr;
  if (!h.checker.failed() && !executed)
    h.checker.fail(h.cycle(), "vluxei64.v completed with an exception");
  if (h.checker.failed()) {
    std::printf("TARGET vluxei64 gather: not measured, the probe gather failed\n");
    return false;
  }

  // Indices of the first three gathers, outside the window
  for (unsigned g = 0; g < 3; g++)
    h.program.push_back({make_m8(load(64, 8 + 8 * g, 10), index_address(0, g))});
  h.run_until_done();
  if (h.checker.failed()) return false;

  // Scheduled loop
  VrfWatch watch(vrf);
  watch.await(phases[0].values);
  h.reads_peak = 0;
  size_t first = h.program.size();
  for (unsigned g = 0; g < kGatherCount; g++) {
    unsigned index_reg = 8 + 8 * (g % 3);
    h.program.push_back({make_m8(vluxei64(0, index_reg), kPage)});
    if (g + 3 < kGatherCount)
      h.program.push_back({make_m8(load(64, index_reg, 10), index_address(0, g + 3))});
  }
  Window   scheduled       = run_phase(h, watch, first, "scheduled loop");
  unsigned scheduled_peak  = h.reads_peak;
  if (!h.checker.failed()) {
    store_group(h, 0, kScratch);
    h.run_until_done();
  }

  // Simple loop
  Window simple;
  if (!h.checker.failed()) {
    watch.await(phases[1].values);
    first = h.program.size();
    for (unsigned g = 0; g < kGatherCount; g++) {
      h.program.push_back({make_m8(load(64, 8, 10), index_address(1, g))});
      h.program.push_back({make_m8(vluxei64(0, 8), kPage)});
    }
    simple = run_phase(h, watch, first, "simple loop");
  }

  std::printf("TARGET vluxei64 gather, %u elements over 1 MiB: %llu cycles, %.3f elements/cycle "
              "(target >= %.2f)\n",
              kGatherCount * kElements, (unsigned long long)scheduled.cycles, scheduled.rate,
              kGatherTarget);
  std::printf("       simple loop (index load right before each gather): %llu cycles, %.3f "
              "elements/cycle\n",
              (unsigned long long)simple.cycles, simple.rate);
  std::printf("       at most %u AR IDs outstanding in the scheduled loop\n", scheduled_peak);

  // Register values through memory
  if (!h.checker.failed()) {
    for (unsigned reg = 0; reg < 32; reg += 8) store_group(h, reg, kScratch + 2048 + reg * 64);
    h.run_until_done();
    if (!h.checker.failed()) h.final_checks();
  }
  h.checker.expect(scheduled.rate >= kGatherTarget, h.cycle(), "gather below 0.75 elements/cycle");
  return !h.checker.failed();
}

}  // namespace tb

namespace tb {

// ----------------------------------------------------------------------------
// Reads outstanding
// ----------------------------------------------------------------------------

// The most AR IDs outstanding at the port, first for a stream of independent
// vle64.v at LMUL 2, then for one vluxei64.v at LMUL 8 whose 64 elements
// each fall in their own 32-byte block. Memory answers after 400 cycles, so
// the figure is the unit's own limit.
bool test_reads_outstanding(Harness &h) {
  constexpr unsigned kTarget = 48;
  target_setup(h);
  h.axi.fixed_latency = 400;
  std::vector<uint8_t> data(0x8000);
  for (auto &byte : data) byte = uint8_t(h.rng.next());
  h.preload(kPage, data);
  if (!start(h)) return false;

  // Stream
  for (unsigned k = 0; k < 32; k++) {
    ncv::Request r = make_m8(load(64, 2 * (1 + k % 15), 10), kPage + 128 * k);
    r.vtype        = ncv::Vtype::make(64, 1, false, false);
    r.vl           = 16;
    h.program.push_back({r});
  }
  h.reads_peak = 0;
  h.run_until_done();
  unsigned stream_peak = h.reads_peak;

  // Gather, indices loaded first
  std::vector<uint64_t> offsets;
  std::unordered_set<uint64_t> used;
  while (offsets.size() < kElements) {
    uint64_t offset = 32 * h.rng.below(kTableBytes / 32);
    if (used.insert(offset).second) offsets.push_back(offset);
  }
  preload_words(h, kIndexBase, offsets);
  h.program.push_back({make_m8(load(64, 8, 10), kIndexBase)});
  h.run_until_done();
  bool   executed = false;
  size_t gather   = h.program.size();
  h.after_commit  = [&](size_t prog, const ncv::Completion &) { executed |= prog == gather; };
  h.program.push_back({make_m8(vluxei64(16, 8), kPage)});
  h.reads_peak = 0;
  h.run_until_done();
  h.after_commit     = nullptr;
  unsigned gather_peak = h.reads_peak;
  h.checker.expect(executed, h.cycle(), "vluxei64.v did not execute");

  for (unsigned reg = 0; reg < 32; reg += 8) store_group(h, reg, kScratch + reg * 64);
  h.run_until_done();
  if (!h.checker.failed()) h.final_checks();

  std::printf("TARGET AR IDs outstanding, vle64.v stream at LMUL 2: %u (target %u)\n", stream_peak,
              kTarget);
  std::printf("TARGET AR IDs outstanding, one vluxei64.v at LMUL 8: %u (target %u)\n", gather_peak,
              kTarget);
  h.checker.expect(stream_peak >= kTarget, h.cycle(), "fewer than 48 reads outstanding for the stream");
  h.checker.expect(gather_peak >= kTarget, h.cycle(), "fewer than 48 reads outstanding for the gather");
  return !h.checker.failed();
}

}  // namespace tb

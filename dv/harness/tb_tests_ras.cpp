// ============================================================================
// tb_tests_ras.cpp
// Buffer bit flips, x0 strides, trimmed vl, late responses
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "ncv_encode.h"
#include "ncv_ras_regs.h"
#include "tb_harness.h"
#include "tb_tests.h"
#include "tb_vpi.h"

namespace tb {

using namespace ncv::enc;

namespace {

// ----------------------------------------------------------------------------
// Address map
// ----------------------------------------------------------------------------

constexpr uint64_t kData      = 0x80000000ull;  // 64 KiB of operands
constexpr uint64_t kDataPhys  = 0x1280000000ull;
constexpr uint64_t kDataBytes = 64 * 1024;
constexpr uint64_t kInit      = 0x81000000ull;  // register images
constexpr uint64_t kInitBytes = 0x10000;
constexpr uint64_t kMasks     = 0x81010000ull;  // mask bytes, never stored to
constexpr uint64_t kMaskBytes = 0x4000;
constexpr uint64_t kDump      = 0x98000000ull;  // register dumps
constexpr uint64_t kDumpBytes = 1ull << 20;
constexpr uint64_t kTrim      = 0xc0000000ull;  // page pairs of the trim cases
constexpr uint64_t kTrimPhys  = 0x3000000000ull;
constexpr unsigned kTrimPairs = 128;

constexpr uint64_t kPage  = 4096;
constexpr uint64_t kBlock = 32;

const char *const kLoadBuffer  = "u_top.u_mem.u_rdeng";
const char *const kStoreBuffer = "u_top.u_mem.u_stq";

// The held-back read answers after this many cycles, well inside the first
// watchdog epoch (WDOG_LIMIT 0x100 ticks of 16 cycles at reset)
constexpr unsigned kHoldCycles = 400;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

std::vector<uint8_t> random_bytes(Rng &rng, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (auto &byte : bytes) byte = uint8_t(rng.next());
  return bytes;
}

uint64_t little_endian(const uint8_t *bytes, unsigned count) {
  uint64_t value = 0;
  for (unsigned k = 0; k < count; k++) value |= uint64_t(bytes[k]) << (8 * k);
  return value;
}

bool mask_bit(const std::vector<uint8_t> &mask, unsigned element) {
  return (mask[element / 8] >> (element % 8)) & 1;
}

// ----------------------------------------------------------------------------
// Testbench state
// ----------------------------------------------------------------------------

// Memory images and register contents that the tests need to locate words
class Bench {
 public:
  explicit Bench(Harness &h) : h_(h) {}

  std::vector<uint8_t> data;
  std::vector<uint8_t> masks;

  static uint64_t physical(uint64_t vaddr) { return kDataPhys + (vaddr - kData); }

  bool open(BufferMacros &buffer, const char *owner) {
    std::string error = buffer.open(owner);
    if (!error.empty()) h_.checker.fail(0, error);
    return error.empty();
  }

  // Maps and fills memory, resets, enables every interrupt and loads every
  // register from a random image
  bool start() {
    h_.pages.map(kData, kDataPhys, kDataBytes, PAGE_4K);
    h_.pages.map(kInit, kInit, kInitBytes + kMaskBytes, PAGE_4K);
    h_.pages.map(kDump, kDump, kDumpBytes, PAGE_4K);
    data = random_bytes(h_.rng, kDataBytes);
    h_.preload(kData, data);
    masks = random_bytes(h_.rng, kMaskBytes);
    h_.preload(kMasks, masks);

    h_.reset(8, true);
    h_.checker.expect(h_.wait_ready(200), h_.cycle(), "dispatch ready after reset");
    h_.apb_write(NCV_RAS_IRQ_ENABLE_OFFSET, NCV_RAS_CLASS_MASK);
    for (unsigned reg = 0; reg < 32; reg += 8) load_group(reg, 8);
    h_.run_until_done();
    return !h_.checker.failed();
  }

  // Whole-register load of a fresh random image
  void load_group(unsigned reg, unsigned regs) {
    h_.checker.expect(next_image_ + 64 * regs <= kInit + kInitBytes, 0,
                      "register images exhausted");
    std::vector<uint8_t> image = random_bytes(h_.rng, 64 * regs);
    h_.preload(next_image_, image);
    for (unsigned k = 0; k < regs; k++)
      registers_[reg + k].assign(image.begin() + 64 * k, image.begin() + 64 * (k + 1));
    h_.program.push_back(
        {make(load_whole(64, reg, 10, regs), 64, 0, 0, false, false, next_image_)});
    next_image_ += 64 * regs;
  }

  // v0 from 64 mask bytes at slot, returned for the expected values
  std::vector<uint8_t> load_mask(unsigned slot) {
    uint64_t address = kMasks + 64 * slot;
    h_.program.push_back({make(load_whole(8, 0, 10, 1), 64, 0, 0, false, false, address)});
    return std::vector<uint8_t>(masks.begin() + 64 * slot, masks.begin() + 64 * (slot + 1));
  }

  void dump(unsigned reg, unsigned regs) {
    for (unsigned k = 0; k < regs; k++) {
      h_.checker.expect(next_dump_ < kDump + kDumpBytes, 0, "register dump area exhausted");
      h_.program.push_back({make(store_whole(reg + k, 10, 1), 64, 0, 0, false, false, next_dump_)});
      next_dump_ += 64;
    }
  }

  // Single-beat loads or stores that move the buffer ring on by up to 63
  // rows, so the words under test land in rows of either bank
  void advance(bool stores) {
    unsigned count = unsigned(h_.rng.below(64));
    for (unsigned k = 0; k < count; k++) {
      uint64_t address = kData + 0xc000 + kBlock * k;
      uint32_t insn    = stores ? store(64, 20, 10) : load(64, 20, 10);
      h_.program.push_back({make(insn, 64, 0, 4, false, false, address)});
    }
    h_.run_until_done();
  }

  uint64_t data_word(uint64_t vaddr) const { return little_endian(&data[vaddr - kData], 8); }

  // Element of a register at SEW bytes from its last whole-register load
  uint64_t register_element(unsigned reg, unsigned bytes, unsigned element) const {
    unsigned offset = element * bytes;
    return little_endian(&registers_.at(reg + offset / 64)[offset % 64], bytes);
  }

  // Fails unless the host took a trap or trim of program index prog with
  // cause (0 for a trim) and value, or none at all when cause is kNone
  static constexpr unsigned kNone = ~0u;
  void expect_trap(size_t prog, unsigned cause, uint64_t value, const std::string &name) {
    const Harness::Trap *seen = nullptr;
    for (const Harness::Trap &trap : h_.traps)
      if (trap.prog == prog) seen = &trap;
    std::string what = name + " (program index " + std::to_string(prog) + "): ";
    if (cause == kNone) {
      h_.checker.expect(!seen, h_.cycle(), what + "trap or trim where none was expected");
    } else if (!seen) {
      h_.checker.fail(h_.cycle(),
                      what + "no trap or trim, expected " +
                          (cause ? "cause " + std::to_string(cause) : std::string("a trim")) +
                          " at " + std::to_string(value));
    } else {
      h_.checker.expect(seen->cause == cause && seen->vstart == value, h_.cycle(),
                        what + "cause " + std::to_string(seen->cause) + " at " +
                            std::to_string(seen->vstart) + ", expected cause " +
                            std::to_string(cause) + " at " + std::to_string(value));
    }
  }

 private:
  Harness                                 &h_;
  uint64_t                                 next_image_ = kInit;
  uint64_t                                 next_dump_  = kDump;
  std::map<unsigned, std::vector<uint8_t>> registers_;
};

// Gives the next read request a latency of kHoldCycles, so the loads behind
// it keep their rows in the load buffer until it returns
class HoldBack {
 public:
  void arm(Harness &h) {
    min_latency_      = h.axi.min_latency;
    max_latency_      = h.axi.max_latency;
    h.axi.min_latency = kHoldCycles;
    h.axi.max_latency = kHoldCycles;
    requests_         = h.ar_count;
    armed_            = true;
  }

  // The latency is drawn when AR is taken, after this call in the same cycle
  void sample(Harness &h) {
    if (!armed_ || h.ar_count == requests_) return;
    h.axi.min_latency = min_latency_;
    h.axi.max_latency = max_latency_;
    armed_            = false;
  }

 private:
  unsigned min_latency_ = 0;
  unsigned max_latency_ = 0;
  uint64_t requests_    = 0;
  bool     armed_       = false;
};

// ----------------------------------------------------------------------------
// Bit flips after a buffer write
// ----------------------------------------------------------------------------

// A word is recognised by its data in the row written at the last edge and is
// flipped before the next edge. A read at the edge of the write is served
// without the macro, so only reads from the next edge on see the flip.
struct FlipTarget {
  uint64_t              value = 0;
  std::vector<unsigned> bits;
  std::string           name;

  bool     flipped     = false;
  unsigned row         = 0;
  unsigned offset      = 0;
  uint64_t cycle       = 0;
  unsigned reads       = 0;
  bool     overwritten = false;
};

class FlipWatch {
 public:
  FlipWatch(BufferMacros &buffer, std::vector<FlipTarget> list)
      : targets(std::move(list)), buffer_(buffer) {}

  std::vector<FlipTarget> targets;

  void sample(Harness &h) {
    for (FlipTarget &target : targets) {
      if (target.flipped) continue;
      std::vector<std::pair<unsigned, unsigned>> found;
      for (unsigned row : written_)
        for (unsigned offset : BufferMacros::find(buffer_.read(row), target.value))
          found.push_back({row, offset});
      if (found.empty()) continue;
      h.checker.expect(found.size() == 1, h.cycle(),
                       target.name + " " + hex(target.value) + " found " +
                           std::to_string(found.size()) + " times in the rows just written");
      target.flipped = true;
      target.row     = found[0].first;
      target.offset  = found[0].second;
      target.cycle   = h.cycle();
      for (unsigned bit : target.bits) buffer_.flip(target.row, target.offset + bit);
      std::printf("cycle %llu: %s %s in row %u from bit %u, data bits",
                  (unsigned long long)h.cycle(), target.name.c_str(), hex(target.value).c_str(),
                  target.row, target.offset);
      for (unsigned bit : target.bits) std::printf(" %u", bit);
      std::printf(" flipped\n");
    }

    std::vector<unsigned> reads  = buffer_.reads();
    std::vector<unsigned> writes = buffer_.writes();
    for (FlipTarget &target : targets) {
      if (!target.flipped) continue;
      if (std::count(reads.begin(), reads.end(), target.row))
        target.reads++;
      else if (!target.reads && std::count(writes.begin(), writes.end(), target.row))
        target.overwritten = true;
    }
    written_ = writes;
  }

  // True when every word was flipped and then read from the macro
  bool check(Harness &h) const {
    bool landed = true;
    for (const FlipTarget &target : targets) {
      landed = landed && target.flipped && !target.overwritten && target.reads > 0;
      h.checker.expect(target.flipped, h.cycle(),
                       target.name + " " + hex(target.value) + " never written to the buffer");
      if (!target.flipped) continue;
      h.checker.expect(!target.overwritten, h.cycle(),
                       target.name + ": row " + std::to_string(target.row) +
                           " written again before any read, so the flip was lost");
      h.checker.expect(target.reads > 0, h.cycle(),
                       target.name + ": row " + std::to_string(target.row) +
                           " never read from the macro after the flip");
    }
    return landed;
  }

 private:
  BufferMacros         &buffer_;
  std::vector<unsigned> written_;
};

// Runs the program with the watch, then lets committed stores drain until
// the interrupt rises
void run_watched(Harness &h, FlipWatch &watch, HoldBack *hold) {
  h.on_sample = [&]() {
    if (hold) hold->sample(h);
    watch.sample(h);
  };
  h.run_until_done();
  for (unsigned k = 0; k < 3000 && !h.ras_irq(); k++) h.step();
  for (unsigned k = 0; k < 16; k++) h.step();
  h.on_sample = nullptr;
}

std::vector<unsigned> corrected_bits(Rng &rng) { return {unsigned(rng.below(64))}; }

std::vector<unsigned> uncorrectable_bits(Rng &rng) {
  auto [first, second] = uncorrectable_pair(rng, 64);
  return {first, second};
}

FlipTarget word_target(uint64_t value, std::vector<unsigned> bits, const std::string &name) {
  FlipTarget flip;
  flip.value = value;
  flip.bits  = std::move(bits);
  flip.name  = name;
  return flip;
}

// ----------------------------------------------------------------------------
// RAS registers
// ----------------------------------------------------------------------------

unsigned buffer_location(unsigned row, unsigned lane) {
  return (row << NCV_RAS_LOC_BUF_ROW_SHIFT) | (lane << NCV_RAS_LOC_BUF_LANE_SHIFT);
}

struct RasExpect {
  std::map<unsigned, uint32_t> counts;  // every class not listed counts 0
  unsigned                     logged   = 0;
  uint32_t                     location = 0;
  bool                         overflow = false;
};

// Checks counters, status, log and interrupt, then clears all of them
void check_ras(Harness &h, const RasExpect &expected, const std::string &what) {
  for (unsigned k = 0; k < 4; k++) h.step();
  uint32_t counts[NCV_RAS_NUM_CLASSES];
  for (unsigned cls = 0; cls < NCV_RAS_NUM_CLASSES; cls++)
    counts[cls] = h.apb_read(NCV_RAS_COUNT_OFFSET(cls));
  uint32_t status  = h.apb_read(NCV_RAS_IRQ_STATUS_OFFSET);
  uint32_t log     = h.apb_read(NCV_RAS_LOG_STATUS_OFFSET);
  uint32_t loc     = h.apb_read(NCV_RAS_LOG_LOC_OFFSET);
  uint32_t addr_lo = h.apb_read(NCV_RAS_LOG_ADDR_LO_OFFSET);
  uint32_t addr_hi = h.apb_read(NCV_RAS_LOG_ADDR_HI_OFFSET);
  unsigned logged  = (log & NCV_RAS_LOG_CLASS_MASK) >> NCV_RAS_LOG_CLASS_SHIFT;
  std::printf("%s: counts", what.c_str());
  for (unsigned cls = 0; cls < NCV_RAS_NUM_CLASSES; cls++) std::printf(" %u", counts[cls]);
  std::printf(", status %03x, log %03x, loc %04x (expected %04x)\n", status, log, loc,
              expected.location);

  // Counters and status
  uint32_t expected_status = 0;
  for (unsigned cls = 0; cls < NCV_RAS_NUM_CLASSES; cls++) {
    auto     it    = expected.counts.find(cls);
    uint32_t count = it == expected.counts.end() ? 0 : it->second;
    if (count) expected_status |= 1u << cls;
    h.checker.expect(counts[cls] == count, h.cycle(),
                     what + ": COUNT" + std::to_string(cls) + " " + std::to_string(counts[cls]) +
                         ", expected " + std::to_string(count));
  }
  h.checker.expect(status == expected_status, h.cycle(),
                   what + ": IRQ_STATUS " + hex(status) + ", expected " + hex(expected_status));
  h.checker.expect(h.ras_irq(), h.cycle(), what + ": ras_irq_o low with every class enabled");

  // First-error log
  h.checker.expect(log & NCV_RAS_LOG_VALID, h.cycle(), what + ": log not valid");
  h.checker.expect(bool(log & NCV_RAS_LOG_OVERFLOW) == expected.overflow, h.cycle(),
                   what + ": log OVERFLOW " + std::to_string(bool(log & NCV_RAS_LOG_OVERFLOW)) +
                       ", expected " + std::to_string(expected.overflow));
  h.checker.expect(logged == expected.logged, h.cycle(),
                   what + ": logged class " + std::to_string(logged) + ", expected " +
                       std::to_string(expected.logged));
  h.checker.expect(loc == expected.location, h.cycle(),
                   what + ": LOG_LOC " + hex(loc) + ", expected " + hex(expected.location));
  h.checker.expect(addr_lo == 0 && addr_hi == 0, h.cycle(), what + ": LOG_ADDR not zero");

  // Clear for the next case
  for (unsigned cls = 0; cls < NCV_RAS_NUM_CLASSES; cls++)
    if (counts[cls]) h.apb_write(NCV_RAS_COUNT_OFFSET(cls), 0);
  h.apb_write(NCV_RAS_IRQ_STATUS_OFFSET, NCV_RAS_CLASS_MASK);
  h.apb_write(NCV_RAS_LOG_STATUS_OFFSET, NCV_RAS_LOG_VALID);
  h.step();
  h.checker.expect(!h.ras_irq(), h.cycle(), what + ": ras_irq_o still high after clearing");
}

// ----------------------------------------------------------------------------
// Load buffer
// ----------------------------------------------------------------------------

// The load of v8 found the buffer word of an element uncorrectable. The
// load traps at element, the lowest active element with a byte in that
// word, and the whole-register store of v8 that follows must trap at the
// first byte of destination word word, which the load wrote poisoned.
size_t expect_poisoned_v8(Harness &h, Bench &bench, size_t load_index, unsigned element,
                          unsigned word) {
  h.hw_error_at[load_index] = element;
  h.hw_error_data.insert(load_index);
  size_t dump_index         = h.program.size();
  h.hw_error_at[dump_index] = 8 * word;
  h.hw_error_data.insert(dump_index);
  std::printf("expected: cause 19 at element %u with v8 loaded whole and word %u poisoned, so"
              " the store of v8 completes with cause 19 at byte %u\n",
              element, word, 8 * word);
  bench.dump(8, 1);
  return dump_index;
}

// v8 is the physical register that holds every loaded element but the
// poisoned one, each once in the register file and with valid check bits.
// Its remaining word must carry the poison pattern.
void expect_loaded_v8(Harness &h, const Bench &bench, const VrfMacros &vrf, uint64_t base,
                      unsigned element) {
  std::set<unsigned>                      pregs;
  std::set<std::pair<unsigned, unsigned>> slots;
  for (unsigned e = 0; e < 8; e++) {
    if (e == element) continue;
    uint64_t value = bench.data_word(base + 8 * e);
    unsigned found = 0;
    for (unsigned preg = 0; preg < VrfMacros::kPregs; preg++)
      for (unsigned beat = 0; beat < VrfMacros::kBeats; beat++)
        for (unsigned lane = 0; lane < VrfMacros::kLanes; lane++) {
          VrfMacros::Word word = vrf.read(preg, beat, lane);
          if (word.data != value) continue;
          found++;
          pregs.insert(preg);
          slots.insert({beat, lane});
          h.checker.expect(word.check == secded_check(value), h.cycle(),
                           "v8 element " + std::to_string(e) + " in preg " +
                               std::to_string(preg) + " has check bits " + hex(word.check) +
                               ", expected " + hex(secded_check(value)));
        }
    h.checker.expect(found == 1, h.cycle(),
                     "v8 element " + std::to_string(e) + " " + hex(value) + " found " +
                         std::to_string(found) + " times in the register file, expected once");
  }
  h.checker.expect(pregs.size() == 1 && slots.size() == 7, h.cycle(),
                   "v8 elements found in " + std::to_string(pregs.size()) + " registers and " +
                       std::to_string(slots.size()) + " lane words, expected 1 and 7");
  if (pregs.size() != 1 || slots.size() != 7) return;
  for (unsigned beat = 0; beat < VrfMacros::kBeats; beat++)
    for (unsigned lane = 0; lane < VrfMacros::kLanes; lane++) {
      if (slots.count({beat, lane})) continue;
      VrfMacros::Word word     = vrf.read(*pregs.begin(), beat, lane);
      unsigned        syndrome = word.check ^ secded_check(word.data);
      h.checker.expect(syndrome == kPoisonSyndrome, h.cycle(),
                       "v8 element " + std::to_string(element) + " in preg " +
                           std::to_string(*pregs.begin()) + " beat " + std::to_string(beat) +
                           " lane " + std::to_string(lane) + " has syndrome " + hex(syndrome) +
                           ", expected the poison pattern");
    }
}

// vle64.v v8 waits behind a held-back vle64.v v24 while one word of it is
// flipped in the load buffer. A single-bit error is corrected and counted as
// LDB_CE. A double-bit error is counted as LDB_UE, the load writes v8 whole
// with that word poisoned and traps with cause 19 at the element. With first
// set the load is vle64ff.v and the error lies past element 0, where it must
// trap as well rather than trim.
bool load_flip(Harness &h, bool uncorrectable, bool first) {
  Bench        bench(h);
  BufferMacros buffer;
  VrfMacros    vrf;
  if (!bench.open(buffer, kLoadBuffer)) return false;
  std::string error = vrf.open();
  if (!error.empty()) {
    h.checker.fail(0, error);
    return false;
  }
  if (!bench.start()) return false;
  unsigned    cls     = uncorrectable ? NCV_RAS_CLASS_LDB_UE : NCV_RAS_CLASS_LDB_CE;
  uint64_t    base    = kData + 0x2000;
  unsigned    element = first ? unsigned(h.rng.range(1, 7)) : unsigned(h.rng.below(8));
  std::string name =
      std::string(first ? "vle64ff.v" : "vle64.v") + " element " + std::to_string(element);
  FlipWatch watch(
      buffer,
      {word_target(bench.data_word(base + 8 * element),
                   uncorrectable ? uncorrectable_bits(h.rng) : corrected_bits(h.rng), name)});
  HoldBack hold;
  bench.advance(false);
  hold.arm(h);
  h.program.push_back({make(load(64, 24, 10), 64, 0, 8, false, false, kData + 0x1000)});
  size_t   index = h.program.size();
  uint32_t insn  = first ? load_ff(64, 8, 10) : load(64, 8, 10);
  h.program.push_back({make(insn, 64, 0, 8, false, false, base)});
  size_t dump_index = 0;
  if (uncorrectable)
    dump_index = expect_poisoned_v8(h, bench, index, element, element);
  else
    bench.dump(8, 1);
  bench.dump(24, 1);
  run_watched(h, watch, &hold);
  if (!watch.check(h)) return false;
  bench.expect_trap(index, uncorrectable ? ncv::CAUSE_HARDWARE_ERROR : Bench::kNone, element, name);
  if (uncorrectable) {
    bench.expect_trap(dump_index, ncv::CAUSE_HARDWARE_ERROR, 8 * element, "vs1r.v v8");
    expect_loaded_v8(h, bench, vrf, base, element);
  }
  check_ras(h, {{{cls, 1}}, cls, buffer_location(watch.targets[0].row, element % 4), false}, name);
  h.final_checks();
  return !h.checker.failed();
}

}  // namespace

bool test_ldb_single(Harness &h) { return load_flip(h, false, false); }
bool test_ldb_double(Harness &h) { return load_flip(h, true, false); }
bool test_ldb_double_first(Harness &h) { return load_flip(h, true, true); }

namespace {

// ----------------------------------------------------------------------------
// Store buffer
// ----------------------------------------------------------------------------

// One data word of vse64.v v8 is flipped in the store buffer before the
// store drains. A single-bit error is corrected in memory and counted as
// STB_CE. A double-bit error is counted as STB_UE and its W beat carries no
// strobe, so that block of memory keeps its old bytes. The store itself has
// completed by then and reports nothing. The flipped word is in the last
// data beat, which only the last W beat reads when the base is aligned.
bool store_flip(Harness &h, bool uncorrectable) {
  Bench        bench(h);
  BufferMacros buffer;
  if (!bench.open(buffer, kStoreBuffer) || !bench.start()) return false;
  unsigned cls = uncorrectable ? NCV_RAS_CLASS_STB_UE : NCV_RAS_CLASS_STB_CE;

  uint64_t  base    = kData + 0x3000;
  unsigned  element = uncorrectable ? 4 + unsigned(h.rng.below(4)) : unsigned(h.rng.below(8));
  FlipWatch watch(buffer,
                  {word_target(bench.register_element(8, 8, element),
                               uncorrectable ? uncorrectable_bits(h.rng) : corrected_bits(h.rng),
                               "vse64 element " + std::to_string(element))});
  bench.advance(true);
  size_t store_index = h.program.size();
  h.program.push_back({make(store(64, 8, 10), 64, 0, 8, false, false, base)});
  if (uncorrectable)
    h.after_commit = [&](size_t prog, const ncv::Completion &) {
      if (prog == store_index) h.expect_block_unwritten(Bench::physical(base + 8 * element));
    };
  run_watched(h, watch, nullptr);
  h.after_commit = nullptr;
  if (!watch.check(h)) return false;
  bench.expect_trap(store_index, Bench::kNone, 0, "vse64.v");
  check_ras(h, {{{cls, 1}}, cls, buffer_location(watch.targets[0].row, element % 4), false},
            "vse64.v");
  h.final_checks();
  return !h.checker.failed();
}

}  // namespace

bool test_stb_single(Harness &h) { return store_flip(h, false); }
bool test_stb_double(Harness &h) { return store_flip(h, true); }

// ----------------------------------------------------------------------------
// Error collisions in the buffers
// ----------------------------------------------------------------------------

// Corrected and uncorrectable lanes of one load beat: both classes are
// counted in one event and LDB_UE is logged
bool test_ldb_two_classes(Harness &h) {
  Bench        bench(h);
  BufferMacros loads;
  VrfMacros    vrf;
  if (!bench.open(loads, kLoadBuffer)) return false;
  std::string error = vrf.open();
  if (!error.empty()) {
    h.checker.fail(0, error);
    return false;
  }
  if (!bench.start()) return false;
  HoldBack  hold;
  uint64_t  base      = kData + 0x4000;
  unsigned  beat      = unsigned(h.rng.below(2));
  unsigned  corrected = unsigned(h.rng.below(3));
  unsigned  poisoned  = corrected + 1 + unsigned(h.rng.below(3 - corrected));
  unsigned  element   = 4 * beat + poisoned;
  FlipWatch watch(
      loads, {word_target(bench.data_word(base + 32 * beat + 8 * corrected), corrected_bits(h.rng),
                          "corrected lane " + std::to_string(corrected)),
              word_target(bench.data_word(base + 8 * element), uncorrectable_bits(h.rng),
                          "uncorrectable lane " + std::to_string(poisoned))});
  bench.advance(false);
  hold.arm(h);
  h.program.push_back({make(load(64, 24, 10), 64, 0, 8, false, false, kData + 0x1000)});
  size_t load_index = h.program.size();
  h.program.push_back({make(load(64, 8, 10), 64, 0, 8, false, false, base)});
  size_t dump_index = expect_poisoned_v8(h, bench, load_index, element, element);
  bench.dump(24, 1);
  run_watched(h, watch, &hold);
  if (!watch.check(h)) return false;
  h.checker.expect(watch.targets[0].row == watch.targets[1].row, h.cycle(),
                   "the two words of one R beat sit in rows " +
                       std::to_string(watch.targets[0].row) + " and " +
                       std::to_string(watch.targets[1].row));
  bench.expect_trap(load_index, ncv::CAUSE_HARDWARE_ERROR, element, "vle64.v");
  bench.expect_trap(dump_index, ncv::CAUSE_HARDWARE_ERROR, 8 * element, "vs1r.v v8");
  expect_loaded_v8(h, bench, vrf, base, element);
  check_ras(h,
            {{{NCV_RAS_CLASS_LDB_CE, 1}, {NCV_RAS_CLASS_LDB_UE, 1}},
             NCV_RAS_CLASS_LDB_UE,
             buffer_location(watch.targets[1].row, poisoned),
             true},
            "load beat with CE and UE lanes");
  h.final_checks();
  return !h.checker.failed();
}

// Uncorrectable load buffer words that no active element takes a byte of:
// a word past vl in the beat of a short vle64.v and the word of an inactive
// element of a masked vle64.v are counted as LDB_UE, and the load neither
// traps nor poisons its destination. In a masked vle32.v, a word whose low
// element is inactive and whose high element is active traps at the high
// element and poisons the destination word.
bool test_ldb_double_unused(Harness &h) {
  Bench        bench(h);
  BufferMacros buffer;
  if (!bench.open(buffer, kLoadBuffer) || !bench.start()) return false;

  enum Case { kPastVl, kInactive, kHalfActive };
  for (Case which : {kPastVl, kInactive, kHalfActive}) {
    uint64_t base    = kData + 0x6800 + 0x400 * unsigned(which);
    bool     masked  = which != kPastVl;
    unsigned sew     = which == kHalfActive ? 32 : 64;
    uint64_t vl      = which == kPastVl ? h.rng.range(1, 3) : 512 / sew;
    unsigned word    = 0;
    unsigned element = 0;

    // Mask slot with the wanted pattern
    if (masked) {
      std::vector<unsigned> choices;
      for (unsigned slot = 0; choices.empty() && slot < kMaskBytes / 64; slot++) {
        std::vector<uint8_t> bytes(bench.masks.begin() + 64 * slot,
                                   bench.masks.begin() + 64 * (slot + 1));
        for (unsigned w = 0; w < 8; w++) {
          bool low  = which == kInactive ? mask_bit(bytes, w) : mask_bit(bytes, 2 * w);
          bool high = which == kInactive || mask_bit(bytes, 2 * w + 1);
          if (!low && high) choices.push_back(w);
        }
        if (!choices.empty()) bench.load_mask(slot);
      }
      if (choices.empty()) {
        h.checker.fail(h.cycle(), "no mask slot with the wanted pattern");
        return false;
      }
      word    = choices[h.rng.below(choices.size())];
      element = which == kInactive ? word : 2 * word + 1;
    } else {
      word = unsigned(h.rng.range(vl, 3));
    }

    std::string name = which == kPastVl     ? "vle64.v word " + std::to_string(word) + " past vl " +
                                                  std::to_string(vl)
                       : which == kInactive ? "masked vle64.v inactive element " +
                                                  std::to_string(word)
                                            : "masked vle32.v word " + std::to_string(word) +
                                                  " with element " + std::to_string(element) +
                                                  " active";
    FlipWatch watch(buffer, {word_target(bench.data_word(base + 8 * word), uncorrectable_bits(h.rng),
                                         name)});
    HoldBack  hold;
    bench.advance(false);
    hold.arm(h);
    h.program.push_back({make(load(64, 24, 10), 64, 0, 8, false, false, kData + 0x1000)});
    size_t index = h.program.size();
    h.program.push_back({make(load(sew, 8, 10, UNIT, 0, !masked), sew, 0, vl, false, false, base)});
    size_t dump_index = 0;
    if (which == kHalfActive) {
      dump_index = expect_poisoned_v8(h, bench, index, element, word);
    } else {
      std::printf("expected: no trap, v8 not poisoned\n");
      bench.dump(8, 1);
    }
    bench.dump(24, 1);
    run_watched(h, watch, &hold);
    if (!watch.check(h)) return false;
    if (which == kHalfActive) {
      bench.expect_trap(index, ncv::CAUSE_HARDWARE_ERROR, element, name);
      bench.expect_trap(dump_index, ncv::CAUSE_HARDWARE_ERROR, 8 * word, "vs1r.v v8");
    } else {
      bench.expect_trap(index, Bench::kNone, 0, name);
    }
    check_ras(h,
              {{{NCV_RAS_CLASS_LDB_UE, 1}},
               NCV_RAS_CLASS_LDB_UE,
               buffer_location(watch.targets[0].row, word % 4),
               false},
              name);
    if (h.checker.failed()) return false;
  }
  h.final_checks();
  return !h.checker.failed();
}

// Five corrected words in one misaligned register beat, eight in one
// event, and two classes in one store buffer W beat
bool test_buffer_collisions(Harness &h) {
  Bench        bench(h);
  BufferMacros loads;
  BufferMacros stores;
  if (!bench.open(loads, kLoadBuffer) || !bench.open(stores, kStoreBuffer) || !bench.start())
    return false;
  HoldBack hold;

  // vle32.v at block offset 4: register beat 0 takes its bytes from all four
  // words of the first row and word 0 of the second, which register beat 1
  // reads again and must not count again
  {
    uint64_t                block = kData + 0x5000;
    std::vector<FlipTarget> list;
    for (unsigned word = 0; word < 5; word++)
      list.push_back(word_target(bench.data_word(block + 8 * word), corrected_bits(h.rng),
                                 "word " + std::to_string(word)));
    FlipWatch watch(loads, list);
    bench.advance(false);
    hold.arm(h);
    h.program.push_back({make(load(64, 24, 10), 64, 0, 8, false, false, kData + 0x1800)});
    h.program.push_back({make(load(32, 16, 10), 32, 0, 16, false, false, block + 4)});
    bench.dump(16, 1);
    bench.dump(24, 1);
    run_watched(h, watch, &hold);
    if (!watch.check(h)) return false;
    check_ras(h,
              {{{NCV_RAS_CLASS_LDB_CE, 5}},
               NCV_RAS_CLASS_LDB_CE,
               buffer_location(watch.targets[0].row, 0),
               true},
              "five corrected words of one misaligned beat");
  }

  // vle64.v of one register beat at block offset 8 reads two whole rows,
  // and every word of both counts, those outside the access included
  {
    uint64_t                block = kData + 0x5800;
    std::vector<FlipTarget> list;
    for (unsigned word = 0; word < 8; word++)
      list.push_back(word_target(bench.data_word(block + 8 * word), corrected_bits(h.rng),
                                 "word " + std::to_string(word)));
    FlipWatch watch(loads, list);
    bench.advance(false);
    hold.arm(h);
    h.program.push_back({make(load(64, 24, 10), 64, 0, 8, false, false, kData + 0x1000)});
    h.program.push_back({make(load(64, 16, 10), 64, 0, 4, false, false, block + 8)});
    bench.dump(16, 1);
    bench.dump(24, 1);
    run_watched(h, watch, &hold);
    if (!watch.check(h)) return false;
    check_ras(h,
              {{{NCV_RAS_CLASS_LDB_CE, 8}},
               NCV_RAS_CLASS_LDB_CE,
               buffer_location(watch.targets[0].row, 0),
               true},
              "eight corrected words of two rows");
  }

  // Corrected and uncorrectable lanes of the last data beat of a store
  {
    uint64_t base      = kData + 0x6000;
    unsigned corrected = unsigned(h.rng.below(3));
    unsigned poisoned  = corrected + 1 + unsigned(h.rng.below(3 - corrected));
    bench.load_group(8, 1);
    bench.advance(true);
    FlipWatch watch(
        stores, {word_target(bench.register_element(8, 8, 4 + corrected), corrected_bits(h.rng),
                             "corrected lane " + std::to_string(corrected)),
                 word_target(bench.register_element(8, 8, 4 + poisoned), uncorrectable_bits(h.rng),
                             "uncorrectable lane " + std::to_string(poisoned))});
    size_t store_index = h.program.size();
    h.program.push_back({make(store(64, 8, 10), 64, 0, 8, false, false, base)});
    h.after_commit = [&](size_t prog, const ncv::Completion &) {
      if (prog == store_index) h.expect_block_unwritten(Bench::physical(base + kBlock));
    };
    run_watched(h, watch, nullptr);
    h.after_commit = nullptr;
    if (!watch.check(h)) return false;
    h.checker.expect(watch.targets[0].row == watch.targets[1].row, h.cycle(),
                     "the two words of one data beat sit in rows " +
                         std::to_string(watch.targets[0].row) + " and " +
                         std::to_string(watch.targets[1].row));
    check_ras(h,
              {{{NCV_RAS_CLASS_STB_CE, 1}, {NCV_RAS_CLASS_STB_UE, 1}},
               NCV_RAS_CLASS_STB_UE,
               buffer_location(watch.targets[1].row, poisoned),
               true},
              "store beat with CE and UE lanes");
  }
  h.final_checks();
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Strided accesses with rs2 = x0
// ----------------------------------------------------------------------------

namespace {

struct StrideCase {
  bool     store  = false;
  unsigned eew    = 64;
  unsigned nf     = 1;
  int      lmul   = 0;
  bool     x0     = true;  // rs2 = x0, otherwise x11 holding zero
  bool     masked = false;
  uint64_t vl     = 1;
  uint64_t vstart = 0;
  uint64_t base   = 0;
};

}  // namespace

// The active elements of a zero-stride access share one beat only through
// x0 and only when the segment lies inside one 32-byte block. With x11 = 0,
// or with a segment that crosses a block, each active element is accessed
// on its own. Loads are compared through register dumps and stores through
// memory, where a shared beat must leave one whole active segment.
bool test_stride_x0(Harness &h) {
  Bench bench(h);
  if (!bench.start()) return false;

  // Cases
  std::vector<StrideCase> cases;
  uint64_t                next = kData + 0x8000;
  auto add = [&](bool store, unsigned eew, unsigned nf, bool x0, int64_t offset) {
    StrideCase c;
    c.store          = store;
    c.eew            = eew;
    c.nf             = nf;
    c.x0             = x0;
    c.masked         = h.rng.chance(0.4);
    c.lmul           = nf > 1 ? 0 : int(h.rng.below(4)) - (eew == 64 ? 0 : int(h.rng.below(2)));
    ncv::Vtype vtype = ncv::Vtype::make(eew, c.lmul, false, false);
    unsigned   vlmax = ncv::vlmax(vtype);
    c.vl             = h.rng.chance(0.5) ? vlmax : h.rng.range(1, vlmax);
    c.vstart         = h.rng.chance(0.2) && c.vl > 2 ? h.rng.below(c.vl / 2) : 0;
    unsigned segment = nf * eew / 8;
    if (offset < 0) offset = int64_t(eew / 8 * h.rng.below((kBlock - segment) / (eew / 8) + 1));
    c.base = next + uint64_t(offset);
    next += 2 * kBlock;
    cases.push_back(c);
  };
  for (unsigned eew : {8u, 16u, 32u, 64u})
    for (bool store : {false, true})
      for (bool x0 : {true, true, false}) add(store, eew, 1, x0, -1);
  for (bool store : {false, true}) {
    add(store, 16, 3, true, -1);
    add(store, 32, 2, true, -1);
    add(store, 64, 1, true, 28);
    add(store, 32, 4, true, 24);
  }

  // Committed stores drain after their commit, so the bus is watched until
  // it has been quiet for a while
  auto settle = [&]() {
    h.run_until_done();
    uint64_t quiet = 0;
    for (unsigned k = 0; k < 5000 && quiet < 300; k++) {
      uint64_t beats = h.w_beats;
      h.step();
      quiet = h.idle() && h.w_beats == beats ? quiet + 1 : 0;
    }
  };

  unsigned slot = 0;
  for (const StrideCase &c : cases) {
    unsigned    bytes   = c.eew / 8;
    unsigned    segment = c.nf * bytes;
    unsigned    regs    = c.nf * (c.lmul > 0 ? 1u << c.lmul : 1u);
    std::string name    = std::string(c.store ? "vsse" : "vlse") + std::to_string(c.eew) +
                       (c.nf > 1 ? " nf " + std::to_string(c.nf) : "") + (c.x0 ? " x0" : " x11=0") +
                       (c.masked ? " masked" : "") + " vl " + std::to_string(c.vl) + " vstart " +
                       std::to_string(c.vstart) + " at " + hex(c.base);

    // Mask and store data
    std::vector<uint8_t> mask;
    if (c.masked) mask = bench.load_mask(slot++);
    if (c.store) bench.load_group(8, regs == 3 ? 4 : regs);
    settle();

    // The access alone
    uint64_t     r_before = h.r_beats;
    uint64_t     w_before = h.w_beats;
    size_t       index    = h.program.size();
    unsigned     field    = c.x0 ? 0 : 11;
    uint32_t     insn     = c.store ? store(c.eew, 8, 10, STRIDED, field, !c.masked, c.nf)
                                    : load(c.eew, 8, 10, STRIDED, field, !c.masked, c.nf);
    ncv::Request request  = make(insn, c.eew, c.lmul, c.vl, false, false, c.base, 0);
    request.vstart        = c.vstart;
    h.program.push_back({request});
    settle();
    bench.expect_trap(index, Bench::kNone, 0, name);

    // Beats on the bus
    std::vector<unsigned> active;
    for (unsigned i = unsigned(c.vstart); i < c.vl; i++)
      if (!c.masked || mask_bit(mask, i)) active.push_back(i);
    uint64_t blocks   = ((c.base + segment - 1) / kBlock) - (c.base / kBlock) + 1;
    bool     shared   = c.x0 && blocks == 1;
    uint64_t expected = shared ? (active.empty() ? 0 : 1) : active.size() * blocks;
    uint64_t seen     = c.store ? h.w_beats - w_before : h.r_beats - r_before;
    std::printf("%s: %zu active, %llu %s beats, expected %llu\n", name.c_str(), active.size(),
                (unsigned long long)seen, c.store ? "W" : "R", (unsigned long long)expected);
    h.checker.expect(seen == expected, h.cycle(),
                     name + ": " + std::to_string(seen) + (c.store ? " W" : " R") +
                         " beats, expected " + std::to_string(expected));

    // One whole segment at the address
    if (c.store && shared && !active.empty()) {
      std::vector<uint8_t> memory(segment);
      for (unsigned k = 0; k < segment; k++) memory[k] = h.phys.read8(Bench::physical(c.base + k));
      unsigned per_field = c.lmul > 0 ? 1u << c.lmul : 1u;
      bool     whole     = false;
      for (unsigned i : active) {
        bool match = true;
        for (unsigned f = 0; f < c.nf; f++)
          match = match && little_endian(&memory[f * bytes], bytes) ==
                               bench.register_element(8 + f * per_field, bytes, i);
        whole = whole || match;
      }
      h.checker.expect(whole, h.cycle(),
                       name + ": memory at the address is no whole active segment");
    }
    if (!c.store) bench.dump(8, regs);
  }
  h.run_until_done();
  h.final_checks();
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Trimmed vl of fault-only-first loads
// ----------------------------------------------------------------------------

namespace {

enum class TrimFault { Page, Access, Bus, Straddle };

const char *fault_name(TrimFault fault) {
  switch (fault) {
    case TrimFault::Page:
      return "page fault";
    case TrimFault::Access:
      return "access fault";
    case TrimFault::Bus:
      return "SLVERR or DECERR";
    default:
      return "element across the page";
  }
}

}  // namespace

// Each case has a good page followed by a faulting one. Element or segment
// `position` is the first one that touches the fault: the first byte of the
// faulting page, the error block, or an element or later field that reaches
// into the faulting page. The expected vl is the first active element from there,
// and no trim is expected when none is active below vl.
bool test_fault_first_trim(Harness &h) {
  Bench bench(h);
  h.pages.map(kTrim, kTrimPhys, 2 * kPage * kTrimPairs, PAGE_4K);
  for (unsigned pair = 0; pair < kTrimPairs; pair++) {
    uint64_t good = kTrim + 2 * kPage * pair;
    h.preload(good, random_bytes(h.rng, kPage));
    h.pages.set_fault(good + kPage, pair % 2 ? 2 : 1);
  }
  if (!bench.start()) return false;

  struct Case {
    unsigned  eew      = 8;
    unsigned  nf       = 1;
    int       lmul     = 0;
    uint64_t  vl       = 0;
    unsigned  position = 1;
    TrimFault fault    = TrimFault::Page;
    bool      masked   = false;
  };
  std::vector<Case> cases;
  const TrimFault   kFaults[] = {TrimFault::Page, TrimFault::Access, TrimFault::Bus,
                                 TrimFault::Straddle};
  unsigned          turn      = 0;
  for (unsigned eew : {8u, 16u, 32u, 64u}) {
    unsigned              bytes     = eew / 8;
    unsigned              most      = 512 / eew * 8;
    std::vector<unsigned> positions = {1,          2,
                                       3,          8 / bytes,
                                       32 / bytes, 32 / bytes + 1,
                                       64 / bytes, most / 2,
                                       most - 1,   unsigned(h.rng.range(1, most - 1))};
    std::sort(positions.begin(), positions.end());
    positions.erase(std::unique(positions.begin(), positions.end()), positions.end());
    for (unsigned position : positions) {
      if (position < 1 || position >= most) continue;
      Case c;
      c.eew      = eew;
      c.position = position;
      int least  = 0;
      while ((512u / eew << least) <= position) least++;
      c.lmul  = least + int(h.rng.below(4 - least));
      c.fault = kFaults[turn++ % 4];
      if (c.fault == TrimFault::Straddle && eew == 8) c.fault = TrimFault::Page;
      c.masked       = h.rng.chance(0.3);
      unsigned vlmax = 512u / eew << c.lmul;
      c.vl           = h.rng.chance(0.5) ? vlmax : h.rng.range(position + 1, vlmax);
      cases.push_back(c);
    }
  }

  // Segment forms, and loads whose vl stops right at the fault
  for (unsigned nf : {2u, 3u, 4u})
    for (TrimFault fault : kFaults) {
      Case c;
      c.eew      = nf == 3 ? 16 : 32;
      c.nf       = nf;
      c.position = unsigned(h.rng.range(1, 512 / c.eew - 1));
      c.fault    = fault;
      c.masked   = h.rng.chance(0.3);
      c.vl       = h.rng.range(c.position + 1, 512 / c.eew);
      cases.push_back(c);
    }
  for (unsigned eew : {16u, 64u}) {
    Case c;
    c.eew      = eew;
    c.position = 512 / eew - 1;
    c.vl       = c.position;
    cases.push_back(c);
  }

  struct Expected {
    size_t      prog;
    unsigned    cause;
    uint64_t    value;
    std::string name;
  };
  std::vector<Expected> expected;
  unsigned              page_pair   = 0;
  unsigned              access_pair = 1;
  unsigned              slot        = 0;
  for (const Case &c : cases) {
    unsigned  bytes   = c.eew / 8;
    unsigned  segment = c.nf * bytes;
    unsigned &pair    = c.fault == TrimFault::Access ? access_pair : page_pair;
    if (pair >= kTrimPairs) {
      h.checker.fail(0, "trim cases need more page pairs");
      return false;
    }
    uint64_t good  = kTrim + 2 * kPage * pair;
    uint64_t fault = good + kPage;
    pair += 2;

    // Base address from the fault
    uint64_t base = fault - uint64_t(c.position) * segment;
    if (c.fault == TrimFault::Straddle) base -= c.nf > 1 ? segment - bytes : bytes / 2;
    if (c.fault == TrimFault::Bus) {
      uint64_t block                 = good + kPage / 2;
      base                           = block - uint64_t(c.position) * segment;
      uint64_t phys                  = kTrimPhys + (block - kTrim);
      h.phys.read_error_blocks[phys] = h.rng.chance(0.5) ? 2 : 3;
    }

    // First active element from the fault
    std::vector<uint8_t> mask;
    if (c.masked) mask = bench.load_mask(slot++);
    uint64_t trim = c.vl;
    for (unsigned i = c.position; i < c.vl; i++) {
      if (c.masked && !mask_bit(mask, i)) continue;
      bool touches = c.fault != TrimFault::Bus ||
                     base + uint64_t(i) * segment < base + uint64_t(c.position) * segment + kBlock;
      if (touches) trim = i;
      break;
    }

    size_t index = h.program.size();
    h.program.push_back({make(load(c.eew, 8, 10, UNIT, kLumopFirst, !c.masked, c.nf), c.eew, c.lmul,
                              c.vl, h.rng.chance(0.5), h.rng.chance(0.5), base)});
    std::string name = "vle" + std::to_string(c.eew) +
                       (c.nf > 1 ? "seg" + std::to_string(c.nf) : "") + "ff vl " +
                       std::to_string(c.vl) + " with " + fault_name(c.fault) + " at " +
                       std::to_string(c.position) + (c.masked ? " masked" : "");
    expected.push_back({index, trim < c.vl ? 0u : Bench::kNone, trim, name});
    bench.dump(8, c.nf * (c.lmul > 0 ? 1u << c.lmul : 1u));
  }
  h.run_until_done();
  h.final_checks();
  unsigned trims = 0;
  for (const Expected &e : expected) {
    bench.expect_trap(e.prog, e.cause, e.value, e.name);
    trims += e.cause == 0;
  }
  std::printf("%zu fault-only-first loads, %u trimmed\n", expected.size(), trims);
  h.expect_forms_executed({"fault-only-first load", "fault-only-first segment load"});
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Late responses across a unit reset
// ----------------------------------------------------------------------------

namespace {

constexpr uint64_t kLateWrites = kData + 0x3000;  // 16 slots of 128 bytes each
constexpr uint64_t kLateReuse  = kData + 0x4000;
constexpr uint64_t kLateReads  = kData + 0x5000;
constexpr uint64_t kLateDump   = kDump + 0x10000;

constexpr unsigned kWriteLimit  = 3;     // WDOG_LIMIT ticks for the write time-out
constexpr unsigned kReadLimit   = 32;    // ticks, above twice the worst read latency
constexpr unsigned kExpireWait  = 4000;  // cycles until an expired ID is reported
constexpr unsigned kTakeWait    = 40;    // cycles after a reset until ready rises
constexpr unsigned kOldBDelay   = 10;    // new AW to the old B response
constexpr unsigned kNewBDelay   = 40;    // new AW to its own B response
constexpr unsigned kReadLatency = 10;    // AR to R, well inside the gap of the two B
constexpr uint8_t  kOldByte     = 0x9f;  // memory at the reused address before the store
constexpr uint8_t  kDumpByte    = 0x5a;  // dump area before the dump

const unsigned kResetLengths[] = {3, 4, 5, 6};

// Rounds stop past this many errors, because run_until_done() gives up
// after 50. A failing store and load round can pass 50 alone, so that test
// stops after its first failing round.
constexpr uint64_t kMostFailures = 40;

bool covers_block(uint64_t addr, unsigned len, uint64_t block) {
  uint64_t first = addr & ~(kBlock - 1);
  return block >= first && block <= first + kBlock * len;
}

// A response channel in every cycle. The response offered from the first
// cycle of a unit reset must stay valid with ready low through it and be
// taken in the first cycle ready rises after it.
struct ChannelWatch {
  bool     in_reset     = false;
  unsigned reset_cycles = 0;
  unsigned reset_valid  = 0;
  unsigned reset_ready  = 0;
  unsigned wait_cycles  = 0;
  bool     ready_seen   = false;
  bool     valid_then   = false;

  void sample(bool valid, bool ready) {
    if (in_reset) {
      reset_cycles++;
      reset_valid += valid;
      reset_ready += ready;
      return;
    }
    if (!reset_cycles || ready_seen) return;
    wait_cycles++;
    ready_seen = ready;
    valid_then = valid;
  }

  void check(Harness &h, unsigned cycles, const std::string &what) const {
    std::printf("%s: valid in %u and ready in %u of %u reset cycles, ready %u cycles after it\n",
                what.c_str(), reset_valid, reset_ready, reset_cycles, wait_cycles);
    h.checker.expect(reset_cycles == cycles && reset_valid == cycles, h.cycle(),
                     what + ": response not offered in every cycle of the reset");
    h.checker.expect(reset_ready == 0, h.cycle(),
                     what + ": ready high in " + std::to_string(reset_ready) +
                         " cycles of the unit reset");
    h.checker.expect(ready_seen && wait_cycles <= kTakeWait, h.cycle(),
                     what + ": ready low for " + std::to_string(wait_cycles) +
                         " cycles after the unit reset");
    h.checker.expect(!ready_seen || valid_then, h.cycle(),
                     what + ": response withdrawn before ready rose");
  }
};

struct RasRead {
  uint32_t late        = 0;
  uint32_t unexpected  = 0;
  uint32_t quarantined = 0;
};

RasRead read_late(Harness &h) {
  for (unsigned k = 0; k < 4; k++) h.step();
  RasRead seen;
  seen.late        = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_LATE_RSP));
  seen.unexpected  = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_UNEXP_RSP));
  seen.quarantined = h.apb_read(NCV_RAS_QUARANTINED_OFFSET);
  return seen;
}

void expect_late(Harness &h, const RasRead &seen, uint32_t late, uint32_t quarantined,
                 const std::string &what) {
  std::printf("%s: LATE_RSP %u, UNEXP_RSP %u, QUARANTINED %u\n", what.c_str(), seen.late,
              seen.unexpected, seen.quarantined);
  h.checker.expect(seen.late == late, h.cycle(),
                   what + ": LATE_RSP " + std::to_string(seen.late) + ", expected " +
                       std::to_string(late));
  h.checker.expect(seen.unexpected == 0, h.cycle(),
                   what + ": UNEXP_RSP " + std::to_string(seen.unexpected) + ", expected 0");
  h.checker.expect(seen.quarantined == quarantined, h.cycle(),
                   what + ": QUARANTINED " + std::to_string(seen.quarantined) + ", expected " +
                       std::to_string(quarantined));
}

// Full reset, every interrupt enabled and every register loaded
bool start_round(Harness &h) {
  uint64_t failures = h.checker.failures;
  h.new_program();
  h.reset(8, true);
  h.apb_write(NCV_RAS_IRQ_ENABLE_OFFSET, NCV_RAS_CLASS_MASK);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.preload(kInit, random_bytes(h.rng, 32 * 64));
  for (unsigned reg = 0; reg < 32; reg += 8)
    h.program.push_back({make(load_whole(64, reg, 10, 8), 64, 0, 0, false, false,
                              kInit + 64 * reg)});
  h.run_until_done();
  return h.checker.failures == failures;
}

bool wait_for(Harness &h, unsigned limit, const std::function<bool()> &done) {
  for (unsigned k = 0; k < limit; k++) {
    if (done()) return true;
    h.step();
  }
  return done();
}

// Memory idle is not valid in the two cycles after a store's commit, so the
// wait for it starts later
bool wait_idle(Harness &h, const std::function<bool()> &outstanding) {
  for (unsigned k = 0; k < 3; k++) h.step();
  return wait_for(h, kExpireWait, [&]() { return h.mem_idle() && outstanding(); });
}

struct LateWrites {
  unsigned id   = 0;  // quarantined AWID
  unsigned owed = 0;  // B responses it owes
  uint64_t base = 0;

  bool answers(unsigned bid, uint64_t addr) const {
    uint64_t first = Bench::physical(base);
    return bid == id && addr >= first && addr < first + 2 * kBlock;
  }
};

// Two overlapping vse64.v go out on one AWID, whose B responses the
// interconnect holds until the watchdog has quarantined it and memory idle
// is high
bool quarantine_writes(Harness &h, LateWrites &late) {
  uint64_t failures = h.checker.failures;
  late.base         = kLateWrites + 128 * h.rng.below(16);
  uint64_t    block = Bench::physical(late.base);
  struct Aw {
    unsigned id;
    uint64_t addr;
  };
  std::vector<Aw> writes;
  h.on_write_address = [&](unsigned id, uint64_t addr, unsigned) { writes.push_back({id, addr}); };
  h.hold_b_blocks.insert(block);
  h.apb_write(NCV_RAS_WDOG_LIMIT_OFFSET, kWriteLimit);
  h.program.push_back({make(store(64, 8, 10), 64, 0, 4, false, false, late.base)});
  h.program.push_back({make(store(64, 9, 10), 64, 0, 4, false, false, late.base + 8)});
  h.run_until_done();
  bool expired = wait_for(h, kExpireWait, [&]() { return h.ras_irq(); });
  bool idle    = wait_idle(h, [&]() { return h.idle(); });
  h.on_write_address = nullptr;

  h.checker.expect(expired, h.cycle(), "no interrupt for the write time-out");
  h.checker.expect(idle, h.cycle(), "memory idle low with only the quarantined writes outstanding");
  h.checker.expect(writes.size() >= 2, h.cycle(),
                   std::to_string(writes.size()) + " writes for the two stores");
  if (writes.size() < 2) return false;
  late.id   = writes[0].id;
  late.owed = unsigned(writes.size());
  h.checker.expect(covers_block(writes[0].addr, 0, block), h.cycle(),
                   "first write at " + hex(writes[0].addr) + ", expected " + hex(block));
  for (const Aw &write : writes)
    h.checker.expect(write.id == late.id, h.cycle(),
                     "overlapping write to " + hex(write.addr) + " on AWID " +
                         std::to_string(write.id) + ", expected " + std::to_string(late.id));
  h.checker.expect(h.held_b(late.id) == late.owed && h.withheld_writes() == late.owed, h.cycle(),
                   "B responses not held for every write");

  uint32_t timeouts    = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_WR_TIMEOUT));
  uint32_t log_status  = h.apb_read(NCV_RAS_LOG_STATUS_OFFSET);
  uint32_t log_loc     = h.apb_read(NCV_RAS_LOG_LOC_OFFSET);
  uint32_t quarantined = h.apb_read(NCV_RAS_QUARANTINED_OFFSET);
  std::printf("%u writes on AWID %u from %s: WR_TIMEOUT %u, log %03x loc %u, QUARANTINED %u\n",
              late.owed, late.id, hex(writes[0].addr).c_str(), timeouts, log_status, log_loc,
              quarantined);
  unsigned logged = (log_status & NCV_RAS_LOG_CLASS_MASK) >> NCV_RAS_LOG_CLASS_SHIFT;
  h.checker.expect(timeouts == 1, h.cycle(),
                   "WR_TIMEOUT " + std::to_string(timeouts) + " for one expired AWID, expected 1");
  h.checker.expect((log_status & NCV_RAS_LOG_VALID) && logged == NCV_RAS_CLASS_WR_TIMEOUT &&
                       log_loc == late.id,
                   h.cycle(), "log " + hex(log_status) + " loc " + std::to_string(log_loc) +
                                  ", expected WR_TIMEOUT on the AWID");
  h.checker.expect(quarantined == 1, h.cycle(),
                   "QUARANTINED " + std::to_string(quarantined) + " before the reset, expected 1");
  h.checker.expect(h.mem_idle(), h.cycle(), "memory idle low before the unit reset");
  h.apb_write(NCV_RAS_WDOG_LIMIT_OFFSET, NCV_RAS_WDOG_LIMIT_RESET);
  return h.checker.failures == failures;
}

// The first late B is offered from the first cycle of a unit reset of
// cycles cycles. It must wait for BREADY and then count as LATE_RSP,
// leaving the ID quarantined for the second one.
void reset_with_late_b(Harness &h, const LateWrites &late, unsigned cycles) {
  ChannelWatch watch;
  h.on_b_channel = [&](bool valid, bool ready, unsigned) { watch.sample(valid, ready); };
  h.release_b(late.id, 1);
  uint64_t before = h.b_responses;
  watch.in_reset  = true;
  h.reset(cycles, false);
  watch.in_reset = false;
  h.checker.expect(h.b_responses == before, h.cycle(), "B response taken during the unit reset");
  // A unit reset clears the RAS block, whose enables are set again
  h.apb_write(NCV_RAS_IRQ_ENABLE_OFFSET, NCV_RAS_CLASS_MASK);
  uint32_t quarantined = h.apb_read(NCV_RAS_QUARANTINED_OFFSET);
  wait_for(h, kTakeWait, [&]() { return h.b_responses > before; });
  h.on_b_channel = nullptr;
  std::string what = std::to_string(cycles) + "-cycle unit reset";
  watch.check(h, cycles, what + ", first late B");
  h.checker.expect(h.b_responses == before + 1, h.cycle(), what + ": first late B never taken");
  h.checker.expect(quarantined == 1, h.cycle(),
                   what + ": QUARANTINED " + std::to_string(quarantined) +
                       " after the reset, expected 1");
  expect_late(h, read_late(h), 1, 1, what + ", after the first late B");
}

void late_b_round(Harness &h, unsigned cycles) {
  std::printf("-- unit reset of %u cycles\n", cycles);
  LateWrites late;
  bool       ready = start_round(h) && quarantine_writes(h, late);
  h.hold_b_blocks.clear();
  if (!ready) {
    h.open_b(late.id);
    return;
  }
  reset_with_late_b(h, late, cycles);

  // The other late B responses
  uint64_t before = h.b_responses;
  unsigned rest   = late.owed - 1;
  h.release_b(late.id, rest);
  wait_for(h, kTakeWait * rest, [&]() { return h.b_responses == before + rest; });
  std::string what = std::to_string(cycles) + "-cycle unit reset";
  h.checker.expect(h.b_responses == before + rest, h.cycle(), what + ": late B never taken");
  expect_late(h, read_late(h), late.owed, 0, what + ", after every late B");
  check_ras(h, {{{NCV_RAS_CLASS_LATE_RSP, late.owed}}, NCV_RAS_CLASS_LATE_RSP, late.id, true},
            what + ", RAS block after every late B");
  h.open_b(late.id);
  h.final_checks();
}

}  // namespace

// Two writes on one AWID expire with their B responses held. The first
// late B is offered from the first cycle of a unit reset (rst_ni alone) of
// 3 to 6 cycles and the second after it. Neither may be taken before
// BREADY rises, both count as LATE_RSP and nothing as UNEXP_RSP, and the
// AWID stays quarantined until the second. The unit reset clears the RAS
// block but not the quarantine, so the WR_TIMEOUT count and log are gone
// afterwards.
bool test_late_b_unit_reset(Harness &h) {
  h.pages.map(kData, kDataPhys, kDataBytes, PAGE_4K);
  h.pages.map(kInit, kInit, kInitBytes, PAGE_4K);
  h.preload(kData, random_bytes(h.rng, kDataBytes));
  for (unsigned cycles : kResetLengths) {
    late_b_round(h, cycles);
    if (h.checker.failures > kMostFailures) break;
  }
  return !h.checker.failed();
}

// As above with the second late B held back. After the reset the host
// stores v1, zero since the reset cleared the register file, to X and
// loads X into v2. The store must take an AWID other than the quarantined
// one. The interconnect returns the old B 10 cycles after the new AW and
// the new B 30 cycles later, answers reads in 10 cycles and applies write
// data only with its B. The load must wait for the new B and return the
// zeros, memory idle must stay low until that B, and the old B counts as
// LATE_RSP.
bool test_late_b_unit_reset_reuse(Harness &h) {
  h.pages.map(kData, kDataPhys, kDataBytes, PAGE_4K);
  h.pages.map(kInit, kInit, kInitBytes, PAGE_4K);
  h.pages.map(kDump, kDump, kDumpBytes, PAGE_4K);
  h.preload(kData, random_bytes(h.rng, kDataBytes));
  h.writes_at_b     = true;
  h.axi.min_latency = kReadLatency;
  h.axi.max_latency = kReadLatency;
  for (unsigned cycles : kResetLengths) {
    std::printf("-- unit reset of %u cycles\n", cycles);
    std::string what = std::to_string(cycles) + "-cycle unit reset";
    LateWrites  late;
    bool        ready = start_round(h) && quarantine_writes(h, late);
    h.hold_b_blocks.clear();
    if (!ready) {
      h.open_b(late.id);
      continue;
    }
    reset_with_late_b(h, late, cycles);

    // Store and load of X
    uint64_t x     = kLateReuse + 128 * h.rng.below(32);
    uint64_t block = Bench::physical(x);
    h.preload(x, std::vector<uint8_t>(kBlock, kOldByte));
    h.preload(kLateDump, std::vector<uint8_t>(64, kDumpByte));
    h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after the unit reset");
    size_t store_index = h.program.size();
    h.program.push_back({make(store(64, 1, 10), 64, 0, 4, false, false, x)});
    h.program.push_back({make(load(64, 2, 10), 64, 0, 4, false, false, x)});
    h.program.push_back({make(store_whole(2, 10, 1), 64, 0, 0, false, false, kLateDump)});

    // Events, checked as they happen because the load's wrong data, if any,
    // fails every byte of the dump afterwards
    bool     new_aw       = false;
    unsigned new_id       = 0;
    uint64_t aw_cycle     = 0;
    uint64_t commit_cycle = 0;
    uint64_t old_b_cycle  = 0;
    uint64_t new_b_cycle  = 0;
    uint64_t load_ar      = 0;
    uint64_t idle_cycle   = 0;
    bool     old_released = false;
    bool     new_released = false;
    h.on_write_address = [&](unsigned id, uint64_t addr, unsigned len) {
      if (new_aw || !covers_block(addr, len, block)) return;
      new_aw   = true;
      new_id   = id;
      aw_cycle = h.cycle();
      h.hold_b(id);
      h.checker.expect(id != late.id, h.cycle(),
                       what + ": store to X sent on the quarantined AWID " + std::to_string(id));
    };
    h.on_write_response = [&](unsigned id, uint64_t addr, unsigned) {
      if (late.answers(id, addr)) old_b_cycle = h.cycle();
      if (covers_block(addr, 0, block)) new_b_cycle = h.cycle();
    };
    h.on_read_address = [&](unsigned, uint64_t addr, unsigned len) {
      if (load_ar || !covers_block(addr, len, block)) return;
      load_ar = h.cycle();
      h.checker.expect(new_b_cycle != 0, h.cycle(),
                       what + ": load of X read before the store's own B response");
    };
    h.after_commit = [&](size_t prog, const ncv::Completion &) {
      if (prog == store_index) commit_cycle = h.cycle();
    };
    h.on_sample = [&]() {
      if (new_aw && !old_released && h.cycle() >= aw_cycle + kOldBDelay)
        old_released = h.release_b(late.id, late.owed - 1) == late.owed - 1;
      // Later writes on either ID, the dump among them, are not held
      if (new_aw && !new_released && h.cycle() >= aw_cycle + kNewBDelay) {
        new_released = h.release_b(new_id, 1) == 1;
        h.open_b(new_id);
        h.open_b(late.id);
      }
      if (commit_cycle && h.cycle() >= commit_cycle + 2 && !new_b_cycle && !idle_cycle &&
          h.mem_idle()) {
        idle_cycle = h.cycle();
        h.checker.fail(h.cycle(), what + ": memory idle high before the store's own B response");
      }
    };
    h.run_until_done();
    bool idle = wait_idle(h, [&]() { return h.idle(); });
    h.on_write_address  = nullptr;
    h.on_write_response = nullptr;
    h.on_read_address   = nullptr;
    h.after_commit      = nullptr;
    h.on_sample         = nullptr;

    std::printf("store committed at %llu, AW on %u at %llu, old B at %llu, new B at %llu, load AR "
                "at %llu, memory idle at %llu\n",
                (unsigned long long)commit_cycle, new_id, (unsigned long long)aw_cycle,
                (unsigned long long)old_b_cycle, (unsigned long long)new_b_cycle,
                (unsigned long long)load_ar, (unsigned long long)idle_cycle);
    h.checker.expect(idle, h.cycle(), what + ": memory never idle after the store and load");
    h.checker.expect(new_aw && load_ar, h.cycle(), what + ": no write or no read of X");
    h.checker.expect(old_b_cycle && new_b_cycle && old_b_cycle < new_b_cycle, h.cycle(),
                     what + ": old and new B responses not both taken in that order");

    // v2 against the model, through its dump
    unsigned differ = 0;
    for (unsigned k = 0; k < 64; k++) {
      uint8_t seen     = h.phys.read8(kLateDump + k);
      uint8_t expected = h.model.byte(2, k);
      if (seen != expected && differ++ < 4)
        h.checker.fail(h.cycle(), what + ": v2 byte " + std::to_string(k) + " loaded " +
                                      hex(seen) + ", expected " + hex(expected));
    }
    std::printf("v2: %u of 64 bytes differ from the model\n", differ);
    expect_late(h, read_late(h), late.owed, 0, what + ", after the old B");
    check_ras(h, {{{NCV_RAS_CLASS_LATE_RSP, late.owed}}, NCV_RAS_CLASS_LATE_RSP, late.id, true},
              what + ", RAS block after the store and load");
    h.open_b(late.id);
    h.open_b(new_id);
    h.final_checks();
    if (h.checker.failed()) break;
  }
  return !h.checker.failed();
}

// A load whose reads are lost expires, traps with a load access fault and
// runs again on other ARIDs. The lost reads are then answered from the
// first cycle of a unit reset of 3 to 6 cycles. No beat may be taken before
// RREADY rises, each burst counts one LATE_RSP and nothing UNEXP_RSP, and
// the quarantine ends with the last burst.
bool test_late_r_unit_reset(Harness &h) {
  h.pages.map(kData, kDataPhys, kDataBytes, PAGE_4K);
  h.pages.map(kInit, kInit, kInitBytes, PAGE_4K);
  h.pages.map(kDump, kDump, kDumpBytes, PAGE_4K);
  h.preload(kData, random_bytes(h.rng, kDataBytes));
  for (unsigned cycles : kResetLengths) {
    std::printf("-- unit reset of %u cycles\n", cycles);
    std::string what = std::to_string(cycles) + "-cycle unit reset";
    uint64_t failures = h.checker.failures;
    h.phys.lost_blocks.clear();
    if (!start_round(h)) continue;
    h.traps.clear();

    // Lost reads of a 128-byte load
    uint64_t base = kLateReads + 128 * h.rng.below(16);
    for (uint64_t offset = 0; offset < 128; offset += kBlock)
      h.phys.lost_blocks.insert(Bench::physical(base + offset));
    std::vector<unsigned> lost;
    h.on_read_address = [&](unsigned id, uint64_t addr, unsigned) {
      if (h.traps.empty() && addr >= Bench::physical(base) && addr < Bench::physical(base + 128))
        lost.push_back(id);
    };
    h.apb_write(NCV_RAS_WDOG_LIMIT_OFFSET, kReadLimit);
    size_t load_index = h.program.size();
    h.program.push_back({make(load(64, 8, 10), 64, 1, 16, false, false, base)});
    h.program.push_back({make(store_whole(8, 10, 2), 64, 0, 0, false, false, kLateDump)});
    h.run_until_done();
    bool idle = wait_idle(h, [&]() { return h.reads_outstanding() == lost.size(); });
    h.on_read_address = nullptr;

    bool fault = h.traps.size() == 1 && h.traps[0].prog == load_index &&
                 h.traps[0].cause == ncv::CAUSE_LOAD_ACCESS && h.traps[0].vstart == 0;
    h.checker.expect(fault, h.cycle(),
                     what + ": no load access fault at element 0 for the lost reads");
    h.checker.expect(!lost.empty() && idle, h.cycle(),
                     what + ": memory idle low with only the lost reads outstanding");
    uint32_t timeouts    = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_RD_TIMEOUT));
    uint32_t quarantined = h.apb_read(NCV_RAS_QUARANTINED_OFFSET);
    std::printf("%zu lost reads: RD_TIMEOUT %u, QUARANTINED %u\n", lost.size(), timeouts,
                quarantined);
    h.checker.expect(timeouts == lost.size() && quarantined == lost.size(), h.cycle(),
                     what + ": RD_TIMEOUT " + std::to_string(timeouts) + " and QUARANTINED " +
                         std::to_string(quarantined) + " for " + std::to_string(lost.size()) +
                         " lost reads");
    h.apb_write(NCV_RAS_WDOG_LIMIT_OFFSET, NCV_RAS_WDOG_LIMIT_RESET);
    if (h.checker.failures != failures) continue;

    // Late beats from the first cycle of the reset
    ChannelWatch watch;
    unsigned     first_id = 0;
    bool         first    = false;
    h.on_r_channel = [&](bool valid, bool ready, unsigned id, bool last) {
      watch.sample(valid, ready);
      if (valid && ready && last && !first) {
        first    = true;
        first_id = id;
      }
    };
    h.release_lost_reads();
    uint64_t beats = h.r_beats;
    watch.in_reset = true;
    h.reset(cycles, false);
    watch.in_reset = false;
    h.checker.expect(h.r_beats == beats, h.cycle(), what + ": R beat taken during the unit reset");
    h.apb_write(NCV_RAS_IRQ_ENABLE_OFFSET, NCV_RAS_CLASS_MASK);
    wait_for(h, kTakeWait + 16 * unsigned(lost.size()),
             [&]() { return h.reads_outstanding() == 0; });
    h.on_r_channel = nullptr;
    watch.check(h, cycles, what + ", first late R beat");
    h.checker.expect(h.reads_outstanding() == 0, h.cycle(), what + ": late R beats never taken");
    uint32_t owed = uint32_t(lost.size());
    expect_late(h, read_late(h), owed, 0, what + ", after the late R");
    check_ras(h, {{{NCV_RAS_CLASS_LATE_RSP, owed}}, NCV_RAS_CLASS_LATE_RSP, first_id, owed > 1},
              what + ", RAS block after the late R");
    h.final_checks();
    if (h.checker.failures > kMostFailures) break;
  }
  return !h.checker.failed();
}

}  // namespace tb

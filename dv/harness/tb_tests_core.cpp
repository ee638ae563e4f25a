// ============================================================================
// tb_tests_core.cpp
// Front-end, FP reduction and RAS tests of ncv_top
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <unordered_set>
#include <vector>

#include "ncv_encode.h"
#include "ncv_fp.h"
#include "ncv_ras_regs.h"
#include "tb_harness.h"
#include "tb_tests.h"
#include "tb_vpi.h"

namespace tb {

using namespace ncv::enc;

namespace {

// ----------------------------------------------------------------------------
// Address map and encodings
// ----------------------------------------------------------------------------

constexpr uint64_t kData         = 0x80000000ull;
constexpr uint64_t kDataPhys     = 0x1280000000ull;
constexpr uint64_t kDataBytes    = 64 * 1024;
constexpr uint64_t kScratch      = 0x90000000ull;
constexpr uint64_t kScratchBytes = 32 * 1024;

constexpr unsigned kQueueMulFp     = 1;
constexpr unsigned kQueueLoadStore = 3;

// funct6 values
constexpr unsigned kVadd         = 0x00;
constexpr unsigned kVredsum      = 0x00;
constexpr unsigned kVwredsum     = 0x31;
constexpr unsigned kVmv          = 0x17;
constexpr unsigned kVmul         = 0x25;
constexpr unsigned kVdivu        = 0x20;
constexpr unsigned kVremu        = 0x22;
constexpr unsigned kVid          = 0x14;
constexpr unsigned kVmvxs        = 0x10;
constexpr unsigned kVslidedown   = 0x0f;
constexpr unsigned kVslide1down  = 0x0f;
constexpr unsigned kVfadd        = 0x00;
constexpr unsigned kVfredusum    = 0x01;
constexpr unsigned kVfredosum    = 0x03;
constexpr unsigned kVfredmin     = 0x05;
constexpr unsigned kVfredmax     = 0x07;
constexpr unsigned kVfwredusum   = 0x31;
constexpr unsigned kVfwredosum   = 0x33;
constexpr unsigned kVfdiv        = 0x20;
constexpr unsigned kVfunary1     = 0x13;
constexpr unsigned kVfmul        = 0x24;
constexpr unsigned kVfmacc       = 0x2c;

// Whole-group store of an aligned group, so the final memory compare checks it
ncv::Request store_group(unsigned reg, unsigned regs, uint64_t address) {
  return make(store_whole(reg, 10, regs), 64, 0, 0, false, false, address);
}

void core_map(Harness &h) {
  h.pages.map(kData, kDataPhys, kDataBytes, PAGE_4K);
  h.pages.map(kScratch, kScratch, kScratchBytes, PAGE_4K);
}

std::vector<uint8_t> random_bytes(Rng &rng, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (auto &byte : bytes) byte = uint8_t(rng.next());
  return bytes;
}

uint64_t word_of(const std::vector<uint8_t> &bytes, size_t index) {
  uint64_t value = 0;
  for (unsigned b = 0; b < 8; b++) value |= uint64_t(bytes[8 * index + b]) << (8 * b);
  return value;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

bool start(Harness &h) {
  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  return !h.checker.failed();
}

bool open_hooks(Harness &h, VrfMacros *vrf, IssueSelect *select) {
  std::string error = vrf ? vrf->open() : "";
  if (error.empty() && select) error = select->open();
  if (!error.empty()) h.checker.fail(0, error);
  return error.empty();
}

// ----------------------------------------------------------------------------
// Register file words
// ----------------------------------------------------------------------------

struct Word {
  unsigned preg = 0;
  unsigned beat = 0;
  unsigned lane = 0;
  unsigned index() const { return (preg * VrfMacros::kBeats + beat) * VrfMacros::kLanes + lane; }
  unsigned log_loc() const { return (preg << 3) | (beat << 2) | lane; }
};

constexpr unsigned kWords = VrfMacros::kPregs * VrfMacros::kBeats * VrfMacros::kLanes;

Word word_at(unsigned index) {
  Word word;
  word.lane = index % VrfMacros::kLanes;
  word.beat = (index / VrfMacros::kLanes) % VrfMacros::kBeats;
  word.preg = index / (VrfMacros::kLanes * VrfMacros::kBeats);
  return word;
}

std::vector<uint64_t> snapshot(const VrfMacros &vrf) {
  std::vector<uint64_t> data(kWords);
  for (unsigned k = 0; k < kWords; k++) {
    Word word = word_at(k);
    data[k]   = vrf.read(word.preg, word.beat, word.lane).data;
  }
  return data;
}

std::vector<Word> find_value(const VrfMacros &vrf, uint64_t value) {
  std::vector<Word> found;
  for (unsigned k = 0; k < kWords; k++) {
    Word word = word_at(k);
    if (vrf.read(word.preg, word.beat, word.lane).data == value) found.push_back(word);
  }
  return found;
}

void flip_corrected(Harness &h, VrfMacros &vrf, const Word &target) {
  vrf.flip(target.preg, target.beat, target.lane, unsigned(h.rng.below(VrfMacros::kWordBits)));
}

void flip_uncorrectable(Harness &h, VrfMacros &vrf, const Word &target) {
  auto [first, second] = uncorrectable_pair(h.rng, VrfMacros::kWordBits);
  vrf.flip(target.preg, target.beat, target.lane, first);
  vrf.flip(target.preg, target.beat, target.lane, second);
  std::printf("flipped bits %u and %u of preg %u beat %u lane %u\n", first, second, target.preg,
              target.beat, target.lane);
}

// ----------------------------------------------------------------------------
// RAS reads
// ----------------------------------------------------------------------------

struct RasState {
  uint32_t status = 0;
  uint32_t loc    = 0;
  uint32_t addr   = 0;
  uint32_t irq    = 0;
  uint32_t count[NCV_RAS_NUM_CLASSES] = {};
};

RasState read_ras(Harness &h) {
  for (unsigned k = 0; k < 4; k++) h.step();
  RasState state;
  state.status = h.apb_read(NCV_RAS_LOG_STATUS_OFFSET);
  state.loc    = h.apb_read(NCV_RAS_LOG_LOC_OFFSET);
  state.addr   = h.apb_read(NCV_RAS_LOG_ADDR_LO_OFFSET);
  state.irq    = h.apb_read(NCV_RAS_IRQ_STATUS_OFFSET);
  for (unsigned cls = 0; cls < NCV_RAS_NUM_CLASSES; cls++)
    state.count[cls] = h.apb_read(NCV_RAS_COUNT_OFFSET(cls));
  std::printf("RAS log status %08x loc %04x addr %08x, irq status %03x, counts", state.status,
              state.loc, state.addr, state.irq);
  for (unsigned cls = 0; cls < NCV_RAS_NUM_CLASSES; cls++) std::printf(" %u", state.count[cls]);
  std::printf("\n");
  return state;
}

// Clears counters, status and log, so the next injection starts from zero
void clear_ras(Harness &h) {
  for (unsigned cls = 0; cls < NCV_RAS_NUM_CLASSES; cls++) h.apb_write(NCV_RAS_COUNT_OFFSET(cls), 0);
  h.apb_write(NCV_RAS_IRQ_STATUS_OFFSET, NCV_RAS_CLASS_MASK);
  h.apb_write(NCV_RAS_LOG_STATUS_OFFSET, NCV_RAS_LOG_VALID);
  h.step();
}

// One logged register file event and exactly the expected counts
void check_ras(Harness &h, const RasState &state, unsigned logged_class, unsigned loc,
               const std::map<unsigned, unsigned> &counts, bool overflow) {
  unsigned cls = (state.status & NCV_RAS_LOG_CLASS_MASK) >> NCV_RAS_LOG_CLASS_SHIFT;
  h.checker.expect(state.status & NCV_RAS_LOG_VALID, h.cycle(), "RAS log not valid");
  h.checker.expect(bool(state.status & NCV_RAS_LOG_OVERFLOW) == overflow, h.cycle(),
                   std::string("RAS log overflow ") + (overflow ? "clear" : "set"));
  h.checker.expect(cls == logged_class, h.cycle(),
                   "RAS log class " + std::to_string(cls) + ", expected " + std::to_string(logged_class));
  h.checker.expect(state.loc == loc, h.cycle(), "RAS log location " + hex(state.loc) + ", expected " + hex(loc));
  h.checker.expect(state.addr == 0, h.cycle(), "RAS log address not zero for a register file event");
  uint32_t status = 0;
  for (unsigned c = 0; c < NCV_RAS_NUM_CLASSES; c++) {
    auto     it       = counts.find(c);
    unsigned expected = it == counts.end() ? 0 : it->second;
    if (expected) status |= 1u << c;
    h.checker.expect(state.count[c] == expected, h.cycle(),
                     "RAS count of class " + std::to_string(c) + " is " + std::to_string(state.count[c]) +
                         ", expected " + std::to_string(expected));
  }
  h.checker.expect(state.irq == status, h.cycle(), "RAS status " + hex(state.irq) + ", expected " + hex(status));
  h.checker.expect(h.ras_irq(), h.cycle(), "ras_irq_o low with the status bits enabled");
}

}  // namespace

// ----------------------------------------------------------------------------
// R2: a killed producer in its pipe, its registers handed to a load
// ----------------------------------------------------------------------------

// Each round kills a wrong-path LMUL 8 producer (vmul, vdivu, vfdiv or vle64)
// a chosen number of cycles after it is selected, while it is still in its
// pipe, in the divider or waiting for read data. The correct path loads the
// same architectural group, which rename maps onto the registers the producer
// had, and a vadd chains on the load. After the flush every register file
// write must carry the load's or the vadd's data, so a late write or an early
// wake-up of the vadd by the killed producer fails the round.
bool test_r2_kill_producer(Harness &h) {
  VrfMacros   vrf;
  IssueSelect select;
  if (!open_hooks(h, &vrf, &select)) return false;
  core_map(h);
  // The load's delay counts from its first register write, because its
  // read latency varies
  struct Producer {
    const char *name;
    uint32_t    insn;
    unsigned    queue;
    bool        from_write;
    unsigned    delays[4];
  };
  const Producer producers[] = {
      {"vmul", opv(kVmul, MVV, 24, 8, 16), kQueueMulFp, false, {2, 8, 12, 16}},
      {"vdivu", opv(kVdivu, MVV, 24, 8, 16), kQueueMulFp, false, {20, 60, 150, 300}},
      {"vfdiv", opv(kVfdiv, FVV, 24, 8, 16), kQueueMulFp, false, {20, 60, 120, 250}},
      {"vle64", load(64, 24, 10), kQueueLoadStore, true, {0, 1, 3, 6}},
  };
  constexpr unsigned kRounds = 16;
  std::vector<std::vector<uint8_t>> loads;
  for (unsigned round = 0; round < kRounds; round++) {
    loads.push_back(random_bytes(h.rng, 512));
    h.preload(kData + 512 * round, loads.back());
  }
  h.preload(kData + 0x8000, random_bytes(h.rng, 512 * kRounds));
  h.axi.min_latency   = 4;
  h.axi.max_latency   = 60;
  h.host.dispatch_gap = 0.0;

  // v8[i] = i + offset and an odd v16, so each wrong-path result differs
  const uint64_t offset     = h.rng.next();
  const uint64_t multiplier = h.rng.next() | 1;
  h.program.push_back({make(opv(kVid, MVV, 8, 0, 0x11), 64, 3, 64)});
  h.program.push_back({make(opv(kVadd, IVX, 8, 8, 10), 64, 3, 64, false, false, offset)});
  h.program.push_back({make(opv(kVmv, IVX, 16, 0, 10), 64, 3, 64, false, false, multiplier)});
  if (!start(h)) return false;
  h.run_until_done();
  if (h.checker.failed()) return false;

  std::map<std::string, unsigned> reached;
  for (unsigned round = 0; round < kRounds && !h.checker.failed(); round++) {
    const Producer &producer = producers[round % 4];
    const unsigned  delay    = producer.delays[round / 4];
    h.wrong_path = [&producer, round]() {
      return make(producer.insn, 64, 3, 64, false, false, kData + 0x8000 + 512 * round);
    };
    h.program.push_back({make(load(64, 24, 10), 64, 3, 64, false, false, kData + 512 * round)});
    h.program.push_back({make(opv(kVadd, IVV, 0, 24, 8), 64, 3, 64)});
    h.program.push_back({store_group(0, 8, kScratch + 1024 * round)});
    h.program.push_back({store_group(24, 8, kScratch + 1024 * round + 512)});
    std::unordered_set<uint64_t> allowed;
    for (unsigned k = 0; k < 64; k++) {
      allowed.insert(word_of(loads[round], k));
      allowed.insert(word_of(loads[round], k) + k + offset);
    }
    std::vector<uint64_t> before = snapshot(vrf);

    // Kill a fixed number of cycles after the producer is selected
    uint64_t selected = 0;
    h.on_sample = [&]() {
      unsigned rob = 0;
      if (!selected && select.selected(producer.queue, rob)) selected = h.cycle();
    };
    h.open_branch(round % 4, true, 1);
    uint64_t begin = h.cycle();
    while (!selected && h.cycle() - begin < 2000) h.step();
    h.checker.expect(selected != 0, h.cycle(), std::string("wrong-path ") + producer.name + " never selected");
    uint64_t first_write = selected;
    if (producer.from_write) {
      h.on_sample = nullptr;
      for (first_write = 0; !first_write && h.cycle() - begin < 4000;) {
        h.step();
        if (snapshot(vrf) != before) first_write = h.cycle();
      }
    }
    while (h.cycle() < first_write + delay) h.step();

    std::set<unsigned>    wrong_pregs;
    unsigned              written = 0;
    std::vector<uint64_t> at_kill = snapshot(vrf);
    for (unsigned k = 0; k < kWords; k++)
      if (at_kill[k] != before[k]) {
        written++;
        wrong_pregs.insert(word_at(k).preg);
      }

    // From the second edge after the kill only correct-path data is written
    h.fire_branch_events();
    uint64_t              kill_cycle  = 0;
    unsigned              late_writes = 0;
    std::vector<uint64_t> last        = at_kill;
    h.on_sample = [&]() {
      if (!kill_cycle && h.last_kill_cycle >= selected) kill_cycle = h.last_kill_cycle;
      for (unsigned k = 0; k < kWords; k++) {
        Word     word  = word_at(k);
        uint64_t value = vrf.read(word.preg, word.beat, word.lane).data;
        if (value == last[k]) continue;
        last[k] = value;
        if (!kill_cycle || h.cycle() - 1 <= kill_cycle + 1 || allowed.count(value)) continue;
        if (late_writes++ < 4)
          h.checker.fail(h.cycle(), std::string("killed ") + producer.name + " wrote " + hex(value) +
                                        " to preg " + std::to_string(word.preg) + " beat " +
                                        std::to_string(word.beat) + " lane " + std::to_string(word.lane) +
                                        " at edge " + std::to_string(h.cycle() - 1) + ", kill at " +
                                        std::to_string(kill_cycle));
      }
    };
    h.run_until_done();
    h.on_sample = nullptr;

    // The load's registers, found by its data
    std::set<unsigned> load_pregs;
    for (unsigned k = 0; k < 64; k++)
      for (const Word &word : find_value(vrf, word_of(loads[round], k))) load_pregs.insert(word.preg);
    unsigned shared = 0;
    for (unsigned preg : wrong_pregs) shared += load_pregs.count(preg);
    bool hit = written > 0 && written < 64 && shared > 0;
    reached[producer.name] += hit;
    std::printf("round %2u: %-5s killed %llu cycles after select, %2u of 64 words written, %u of its "
                "registers reused by the load, %u late writes%s\n",
                round, producer.name, (unsigned long long)(kill_cycle - selected), written, shared,
                late_writes, hit ? " (case reached)" : "");
  }
  if (h.checker.failed()) return false;
  h.final_checks();
  for (const Producer &producer : producers)
    h.checker.expect(reached[producer.name] > 0, h.cycle(),
                     std::string("no round killed a ") + producer.name +
                         " in mid-stream with its registers reused by the load");
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// R2: an entry is reported only after its last register write
// ----------------------------------------------------------------------------

// Long-latency producers (loads, divider, FP divide and square root, and an
// FMA chained on the divide) complete while the host commits in the cycle of
// the completion. The last macro write of each destination word is taken from
// the register file every cycle and must not come after the completion.
bool test_r2_report_last_write(Harness &h) {
  VrfMacros vrf;
  if (!open_hooks(h, &vrf, nullptr)) return false;
  core_map(h);
  h.axi.min_latency        = 40;
  h.axi.max_latency        = 200;
  h.host.cmpl_ready        = 1.0;
  h.host.commit_same_cycle = 1.0;
  h.host.commit_max_delay  = 1;

  // FP64 operands between 1 and 2^20 with random mantissas, so every result
  // word is distinct, and random integers for the remainder
  std::vector<uint8_t> fp_a(256), fp_b(256);
  for (unsigned k = 0; k < 32; k++) {
    uint64_t a = (uint64_t(1023 + h.rng.below(20)) << 52) | (h.rng.next() >> 12);
    uint64_t b = (uint64_t(1023 + h.rng.below(20)) << 52) | (h.rng.next() >> 12);
    for (unsigned byte = 0; byte < 8; byte++) {
      fp_a[8 * k + byte] = uint8_t(a >> (8 * byte));
      fp_b[8 * k + byte] = uint8_t(b >> (8 * byte));
    }
  }
  std::vector<uint8_t> dividend = random_bytes(h.rng, 256);
  std::vector<uint8_t> divisor  = random_bytes(h.rng, 256);
  for (unsigned k = 0; k < 32; k++) divisor[8 * k + 4] = divisor[8 * k + 5] = divisor[8 * k + 6] = divisor[8 * k + 7] = 0;
  for (unsigned k = 0; k < 32; k++) divisor[8 * k] |= 1;
  h.preload(kData, fp_a);
  h.preload(kData + 0x400, fp_b);
  h.preload(kData + 0x800, dividend);
  h.preload(kData + 0xc00, divisor);

  struct Producer {
    size_t      prog;
    unsigned    reg;
    const char *name;
  };
  std::vector<Producer> producers;
  auto add = [&](ncv::Request request, unsigned reg, const char *name) {
    producers.push_back({h.program.size(), reg, name});
    h.program.push_back({request});
  };
  add(make(load(64, 4, 10), 64, 2, 32, false, false, kData), 4, "vle64 v4");
  add(make(load(64, 8, 10), 64, 2, 32, false, false, kData + 0x400), 8, "vle64 v8");
  add(make(load(64, 20, 10), 64, 2, 32, false, false, kData + 0x800), 20, "vle64 v20");
  add(make(load(64, 24, 10), 64, 2, 32, false, false, kData + 0xc00), 24, "vle64 v24");
  add(make(opv(kVfdiv, FVV, 12, 4, 8), 64, 2, 32), 12, "vfdiv v12");
  add(make(opv(kVremu, MVV, 16, 20, 24), 64, 2, 32), 16, "vremu v16");
  add(make(opv(kVfmacc, FVV, 28, 12, 4), 64, 2, 32), 28, "vfmacc v28");
  add(make(opv(kVfunary1, FVV, 0, 8, 0x00), 64, 2, 32), 0, "vfsqrt v0");
  for (const Producer &producer : producers)
    h.program.push_back({store_group(producer.reg, 4, kScratch + 256 * producer.reg)});

  std::vector<uint64_t> last;
  std::vector<uint64_t> changed(kWords, 0);
  h.on_sample = [&]() {
    if (last.empty()) last = snapshot(vrf);
    for (unsigned k = 0; k < kWords; k++) {
      Word     word  = word_at(k);
      uint64_t value = vrf.read(word.preg, word.beat, word.lane).data;
      if (value == last[k]) continue;
      last[k]    = value;
      changed[k] = h.cycle() - 1;  // written at the previous edge
    }
  };
  if (!start(h)) return false;
  h.run_until_done();
  h.on_sample = nullptr;
  if (h.checker.failed()) return false;

  // Element i of a SEW 64 group lies in register reg + i / 8, beat (i / 4) % 2, lane i % 4
  for (const Producer &producer : producers) {
    uint64_t last_write = 0;
    unsigned found      = 0;
    for (unsigned i = 0; i < 32; i++) {
      uint64_t value = h.model.element(producer.reg, 64, i);
      unsigned beat  = (i / 4) % 2;
      unsigned lane  = i % 4;
      std::vector<unsigned> matches;
      for (unsigned preg = 0; preg < VrfMacros::kPregs; preg++)
        if (vrf.read(preg, beat, lane).data == value) matches.push_back(preg);
      if (matches.size() != 1) continue;
      found++;
      Word word{matches[0], beat, lane};
      last_write = std::max(last_write, changed[word.index()]);
    }
    uint64_t completion = h.cmpl_cycles.size() > producer.prog ? h.cmpl_cycles[producer.prog] : 0;
    std::printf("%-11s last write at edge %llu, completion at edge %llu, %u of 32 words located\n",
                producer.name, (unsigned long long)last_write, (unsigned long long)completion, found);
    h.checker.expect(found >= 28, h.cycle(), std::string(producer.name) + ": destination words not found");
    h.checker.expect(completion >= last_write, h.cycle(),
                     std::string(producer.name) + " reported at edge " + std::to_string(completion) +
                         ", before its last write at edge " + std::to_string(last_write));
  }
  h.final_checks();
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// R3: mixed-LMUL wake-up
// ----------------------------------------------------------------------------

// In each case a consumer reads a group of which one register is produced by
// an older instruction that waits for a slow load. The consumer must not be
// selected before that producer, or it holds the sequencer the producer needs.
bool test_r3_mixed_lmul(Harness &h) {
  IssueSelect select;
  if (!open_hooks(h, nullptr, &select)) return false;
  core_map(h);
  h.preload(kData, random_bytes(h.rng, 4096));
  h.axi.min_latency = 150;
  h.axi.max_latency = 250;
  for (unsigned reg = 0; reg < 32; reg++)
    h.program.push_back({make(opv(kVmv, IVX, reg, 0, 10), 64, 0, 8, false, false, h.rng.next())});
  if (!start(h)) return false;
  h.run_until_done();
  if (h.checker.failed()) return false;

  struct Step {
    uint32_t insn;
    int      lmul;
  };
  struct Case {
    const char       *name;
    std::vector<Step> steps;  // the load, then the producers, the waiting producer last
    Step              consumer;
  };
  const std::vector<Case> cases = {
      {"LMUL 2 add reads {v8, v9}, v9 waits in the integer queue",
       {{load(64, 20, 10), 0}, {opv(kVadd, IVI, 8, 2, 1), 0}, {opv(kVadd, IVV, 9, 20, 3), 0}},
       {opv(kVadd, IVV, 12, 8, 4), 1}},
      {"LMUL 2 add reads {v8, v9}, v9 waits in the multiply queue",
       {{load(64, 20, 10), 0}, {opv(kVadd, IVI, 8, 2, 1), 0}, {opv(kVmul, MVV, 9, 20, 3), 0}},
       {opv(kVadd, IVV, 12, 8, 4), 1}},
      {"LMUL 2 add reads {v8, v9}, v8 waits",
       {{load(64, 20, 10), 0}, {opv(kVadd, IVI, 9, 2, 1), 0}, {opv(kVadd, IVV, 8, 20, 3), 0}},
       {opv(kVadd, IVV, 12, 8, 4), 1}},
      {"LMUL 4 add reads {v8..v11}, v11 waits",
       {{load(64, 20, 10), 0},
        {opv(kVadd, IVI, 8, 2, 1), 0},
        {opv(kVadd, IVI, 9, 2, 2), 0},
        {opv(kVadd, IVI, 10, 2, 3), 0},
        {opv(kVadd, IVV, 11, 20, 3), 0}},
       {opv(kVadd, IVV, 16, 8, 4), 2}},
      {"LMUL 1 add reads v9 of an LMUL 2 group that waits",
       {{load(64, 20, 10), 1}, {opv(kVadd, IVV, 8, 20, 2), 1}},
       {opv(kVadd, IVV, 13, 9, 3), 0}},
  };

  uint64_t address = kData;
  for (size_t index = 0; index < cases.size() && !h.checker.failed(); index++) {
    const Case &test = cases[index];
    size_t      producer = 0;
    for (const Step &step : test.steps) {
      producer         = h.program.size();
      ncv::Request r   = make(step.insn, 64, step.lmul, 8u << step.lmul, false, false, address);
      h.program.push_back({r});
    }
    address += 256;
    size_t consumer = h.program.size();
    h.program.push_back({make(test.consumer.insn, 64, test.consumer.lmul, 8u << test.consumer.lmul)});
    for (unsigned reg = 0; reg < 32; reg += 8)
      h.program.push_back({store_group(reg, 8, kScratch + 2048 * index + 64 * reg)});

    uint64_t producer_select = 0;
    uint64_t consumer_select = 0;
    h.on_sample = [&]() {
      int p = h.rob_of(producer);
      int c = h.rob_of(consumer);
      if (!producer_select && p >= 0 && select.selects(unsigned(p))) producer_select = h.cycle();
      if (!consumer_select && c >= 0 && select.selects(unsigned(c))) consumer_select = h.cycle();
    };
    h.run_until_done();
    h.on_sample = nullptr;
    std::printf("%s: waiting producer selected in cycle %llu, consumer in cycle %llu\n", test.name,
                (unsigned long long)producer_select, (unsigned long long)consumer_select);
    h.checker.expect(producer_select && consumer_select, h.cycle(),
                     std::string(test.name) + ": selection not seen");
    h.checker.expect(consumer_select > producer_select, h.cycle(),
                     std::string(test.name) + ": consumer selected before its waiting producer");
  }
  if (h.checker.failed()) return false;
  h.final_checks();
  return !h.checker.failed();
}

namespace {

// ----------------------------------------------------------------------------
// Double-bit errors in FP sources
// ----------------------------------------------------------------------------

bool secded_begin(Harness &h, VrfMacros &vrf, IssueSelect *select) {
  if (!open_hooks(h, &vrf, select)) return false;
  core_map(h);
  if (!start(h)) return false;
  h.apb_write(NCV_RAS_IRQ_ENABLE_OFFSET, NCV_RAS_CLASS_MASK);
  return !h.checker.failed();
}

// Picks one lane word of the pattern, expected in count words
bool pick_word(Harness &h, const VrfMacros &vrf, uint64_t pattern, size_t count, Word &target) {
  for (unsigned k = 0; k < 8; k++) h.step();
  std::vector<Word> words = find_value(vrf, pattern);
  h.checker.expect(words.size() == count, h.cycle(),
                   "pattern " + hex(pattern) + " found in " + std::to_string(words.size()) +
                       " lane words, expected " + std::to_string(count));
  if (words.empty()) return false;
  target = words[h.rng.below(words.size())];
  return true;
}

// FP64 value in [1, 2) with a random mantissa
uint64_t random_unit(Rng &rng) { return 0x3ff0000000000000ull | (rng.next() >> 12); }

}  // namespace

// vfmacc chained on a vfmul reads a poisoned word of its other multiplicand:
// the vfmacc completes with a hardware error, the vfmul result and the
// instructions after the trap are unaffected, and VRF_UE counts one event
bool test_secded_fma(Harness &h) {
  VrfMacros   vrf;
  IssueSelect select;
  if (!secded_begin(h, vrf, &select)) return false;
  const uint64_t pattern = random_unit(h.rng);
  h.program.push_back({make(opv(kVmv, FVF, 0, 0, 1), 64, 2, 32, false, false, random_unit(h.rng))});
  h.program.push_back({make(opv(kVmv, FVF, 4, 0, 1), 64, 2, 32, false, false, random_unit(h.rng))});
  h.program.push_back({make(opv(kVmv, FVF, 12, 0, 1), 64, 2, 32, false, false, pattern)});
  h.program.push_back({make(opv(kVmv, FVF, 16, 0, 1), 64, 2, 32, false, false, random_unit(h.rng))});
  h.run_until_done();
  Word target;
  if (h.checker.failed() || !pick_word(h, vrf, pattern, 32, target)) return false;
  flip_uncorrectable(h, vrf, target);

  // vfmul.vv v8, v4, v0, then vfmacc.vv v16, v12, v8 chained on it
  size_t producer = h.program.size();
  h.program.push_back({make(opv(kVfmul, FVV, 8, 4, 0), 64, 2, 32)});
  size_t consumer = h.program.size();
  h.program.push_back({make(opv(kVfmacc, FVV, 16, 8, 12), 64, 2, 32)});
  h.hw_error_expected.insert(consumer);
  h.program.push_back({make(opv(kVfadd, FVV, 20, 8, 4), 64, 2, 32)});
  h.program.push_back({store_group(8, 4, kScratch)});
  h.program.push_back({store_group(20, 4, kScratch + 256)});

  uint64_t consumer_select = 0;
  h.on_sample = [&]() {
    int rob = h.rob_of(consumer);
    if (!consumer_select && rob >= 0 && select.selects(unsigned(rob))) consumer_select = h.cycle();
  };
  h.run_until_done();
  h.on_sample = nullptr;
  if (h.checker.failed()) return false;
  uint64_t producer_done = h.cmpl_cycles.size() > producer ? h.cmpl_cycles[producer] : 0;
  std::printf("vfmacc selected in cycle %llu, vfmul completed in cycle %llu\n",
              (unsigned long long)consumer_select, (unsigned long long)producer_done);
  h.checker.expect(consumer_select != 0 && consumer_select < producer_done, h.cycle(),
                   "the vfmacc did not issue before the vfmul completed, so it was not chained");
  RasState state = read_ras(h);
  check_ras(h, state, NCV_RAS_CLASS_VRF_UE, target.log_loc(), {{NCV_RAS_CLASS_VRF_UE, 1}}, false);
  clear_ras(h);
  h.final_checks();
  return !h.checker.failed();
}

namespace {

// One reduction per round reads an LMUL 8 group with one poisoned word and
// completes with a hardware error, counted once in VRF_UE
bool secded_reductions(Harness &h, const std::vector<std::pair<uint32_t, unsigned>> &rounds) {
  VrfMacros vrf;
  if (!secded_begin(h, vrf, nullptr)) return false;
  for (size_t round = 0; round < rounds.size() && !h.checker.failed(); round++) {
    const uint32_t insn    = rounds[round].first;
    const unsigned sew     = rounds[round].second;
    const unsigned source  = 8 + 8 * unsigned(round % 3);
    const uint64_t pattern = random_unit(h.rng);
    h.program.push_back({make(opv(kVmv, IVX, source, 0, 10), 64, 3, 64, false, false, pattern)});
    h.program.push_back({make(opv(kVmv, IVX, 1, 0, 10), 64, 0, 8, false, false, random_unit(h.rng))});
    h.run_until_done();
    Word target;
    if (h.checker.failed() || !pick_word(h, vrf, pattern, 64, target)) return false;
    flip_uncorrectable(h, vrf, target);

    ncv::Request reduction = make(insn | (source << 20), sew, 3, 512 / sew * 8);
    std::printf("round %zu: %s\n", round, ncv::decode(reduction.insn, reduction.vtype).name.c_str());
    h.hw_error_expected.insert(h.program.size());
    h.program.push_back({reduction});
    h.program.push_back({make(opv(kVadd, IVI, 3, 1, 1), 64, 0, 8)});
    h.program.push_back({store_group(3, 1, kScratch + 512 * round)});
    h.run_until_done();
    if (h.checker.failed()) return false;
    RasState state = read_ras(h);
    check_ras(h, state, NCV_RAS_CLASS_VRF_UE, target.log_loc(), {{NCV_RAS_CLASS_VRF_UE, 1}}, false);
    clear_ras(h);

    // The poisoned source is rewritten before the next round reads it
    h.program.push_back({make(opv(kVmv, IVX, source, 0, 10), 64, 3, 64, false, false, 0)});
  }
  h.run_until_done();
  if (!h.checker.failed()) h.final_checks();
  return !h.checker.failed();
}

}  // namespace

// Integer reductions of the permutation unit, SEW 64 and a widening sum
bool test_secded_reduction(Harness &h) {
  return secded_reductions(h, {{opv(kVredsum, MVV, 2, 0, 1), 64}, {opv(kVwredsum, IVV, 2, 0, 1), 32}});
}

// Every FP reduction
bool test_secded_fp_reduction(Harness &h) {
  return secded_reductions(h, {{opv(kVfredosum, FVV, 2, 0, 1), 64},
                               {opv(kVfredusum, FVV, 2, 0, 1), 64},
                               {opv(kVfredmin, FVV, 2, 0, 1), 32},
                               {opv(kVfredmax, FVV, 2, 0, 1), 64},
                               {opv(kVfwredusum, FVV, 2, 0, 1), 32},
                               {opv(kVfwredosum, FVV, 2, 0, 1), 32}});
}

// Poison in the scalar vs1[0] and in a mask word of v0 gives the hardware
// error. A poisoned vs2 word that holds only inactive or tail elements is not
// an operand, so the reduction completes normally with the model's result.
bool test_secded_fp_reduction_sources(Harness &h) {
  enum class Poison { Scalar, Mask, Inactive, Tail };
  struct Round {
    unsigned funct6;
    unsigned sew;
    Poison   where;
  };
  const Round rounds[] = {{kVfredusum, 64, Poison::Scalar},   {kVfwredosum, 32, Poison::Scalar},
                          {kVfredosum, 64, Poison::Mask},     {kVfredmax, 32, Poison::Mask},
                          {kVfredusum, 64, Poison::Inactive}, {kVfredosum, 64, Poison::Inactive},
                          {kVfredusum, 64, Poison::Tail},     {kVfredmin, 64, Poison::Tail}};
  VrfMacros vrf;
  if (!secded_begin(h, vrf, nullptr)) return false;
  unsigned index = 0;
  for (const Round &round : rounds) {
    if (h.checker.failed()) break;
    const unsigned source  = 8 + 8 * (index % 3);
    const bool     masked  = round.where == Poison::Mask || round.where == Poison::Inactive;
    const unsigned vlmax   = 512 / round.sew * 8;
    const uint64_t offset  = h.rng.next() & ~0xffull;
    const uint64_t scalar  = random_unit(h.rng);
    uint64_t       mask    = h.rng.next() | 1;
    unsigned       element = unsigned(h.rng.range(1, 63));
    uint64_t       vl      = vlmax;
    if (round.where == Poison::Inactive) mask &= ~(1ull << element);
    if (round.where == Poison::Tail) {
      vl      = h.rng.range(8, 56);
      element = unsigned(h.rng.range(vl, 63));
    }

    // Element i of the source group is offset + i, so each word is unique
    h.program.push_back({make(opv(kVid, MVV, source, 0, 0x11), 64, 3, 64)});
    h.program.push_back({make(opv(kVadd, IVX, source, source, 10), 64, 3, 64, false, false, offset)});
    h.program.push_back({make(opv(kVmv, IVX, 1, 0, 10), 64, 0, 8, false, false, scalar)});
    h.program.push_back({make(opv(kVmv, IVX, 0, 0, 10), 64, 0, 8, false, false, mask)});
    h.run_until_done();
    for (unsigned k = 0; k < 8; k++) h.step();
    if (h.checker.failed()) return false;

    // Lane 0 of beat 0 holds vs1[0] and the first 64 mask bits
    uint64_t value = round.where == Poison::Scalar ? scalar
                     : round.where == Poison::Mask ? mask
                                                   : offset + element;
    Word target;
    bool found = false;
    for (const Word &word : find_value(vrf, value))
      if (round.where == Poison::Inactive || round.where == Poison::Tail || (word.beat == 0 && word.lane == 0)) {
        target = word;
        found  = true;
      }
    h.checker.expect(found, h.cycle(), "poison target word not found");
    if (!found) return false;
    flip_uncorrectable(h, vrf, target);

    ncv::Request reduction = make(opv(round.funct6, FVV, 2, source, 1, !masked), round.sew, 3, vl);
    reduction.frm          = unsigned(h.rng.below(5));
    bool hardware_error    = round.where == Poison::Scalar || round.where == Poison::Mask;
    std::printf("round %u: %s, vl %llu, poisoned %s\n", index,
                ncv::decode(reduction.insn, reduction.vtype).name.c_str(), (unsigned long long)vl,
                round.where == Poison::Scalar ? "vs1[0]"
                : round.where == Poison::Mask ? "mask word"
                : round.where == Poison::Inactive ? "inactive element"
                                                  : "tail element");
    if (hardware_error) h.hw_error_expected.insert(h.program.size());
    h.program.push_back({reduction});
    if (!hardware_error) h.program.push_back({store_group(2, 1, kScratch + 64 * index)});
    h.run_until_done();
    if (h.checker.failed()) return false;
    RasState state = read_ras(h);
    if (hardware_error)
      check_ras(h, state, NCV_RAS_CLASS_VRF_UE, target.log_loc(), {{NCV_RAS_CLASS_VRF_UE, 1}}, false);
    clear_ras(h);
    index++;
  }
  h.run_until_done();
  if (!h.checker.failed()) h.final_checks();
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// RAS accounting of colliding errors
// ----------------------------------------------------------------------------

namespace {

// Writes v1 (and v2) at SEW 64 with one value each and finds their words
bool write_sources(Harness &h, const VrfMacros &vrf, unsigned count, std::vector<Word> &words) {
  words.clear();
  for (unsigned k = 0; k < count; k++) {
    uint64_t pattern = h.rng.next() | 1;
    h.program.push_back({make(opv(kVmv, IVX, 1 + k, 0, 10), 64, 0, 8, false, false, pattern)});
    h.run_until_done();
    Word target;
    if (h.checker.failed() || !pick_word(h, vrf, pattern, 8, target)) return false;
    for (const Word &word : find_value(vrf, pattern)) words.push_back(word);
  }
  return true;
}

std::vector<Word> beat_words(const Word &word) {
  std::vector<Word> beat;
  for (unsigned lane = 0; lane < VrfMacros::kLanes; lane++) beat.push_back({word.preg, word.beat, lane});
  return beat;
}

void check_counts(Harness &h, const RasState &state, unsigned ce, unsigned ue, unsigned logged_class,
                  const std::set<unsigned> &locs, const char *what) {
  unsigned cls = (state.status & NCV_RAS_LOG_CLASS_MASK) >> NCV_RAS_LOG_CLASS_SHIFT;
  std::string prefix = std::string(what) + ": ";
  h.checker.expect(state.count[NCV_RAS_CLASS_VRF_CE] == ce, h.cycle(),
                   prefix + "VRF_CE " + std::to_string(state.count[NCV_RAS_CLASS_VRF_CE]) +
                       ", expected " + std::to_string(ce));
  h.checker.expect(state.count[NCV_RAS_CLASS_VRF_UE] == ue, h.cycle(),
                   prefix + "VRF_UE " + std::to_string(state.count[NCV_RAS_CLASS_VRF_UE]) +
                       ", expected " + std::to_string(ue));
  for (unsigned c = NCV_RAS_CLASS_VRF_UE + 1; c < NCV_RAS_NUM_CLASSES; c++)
    h.checker.expect(state.count[c] == 0, h.cycle(), prefix + "count of class " + std::to_string(c));
  uint32_t status = (ce ? 1u << NCV_RAS_CLASS_VRF_CE : 0) | (ue ? 1u << NCV_RAS_CLASS_VRF_UE : 0);
  h.checker.expect(state.irq == status, h.cycle(), prefix + "status " + hex(state.irq) + ", expected " + hex(status));
  h.checker.expect(state.status & NCV_RAS_LOG_VALID, h.cycle(), prefix + "log not valid");
  h.checker.expect(state.status & NCV_RAS_LOG_OVERFLOW, h.cycle(), prefix + "log overflow clear");
  h.checker.expect(cls == logged_class, h.cycle(),
                   prefix + "log class " + std::to_string(cls) + ", expected " + std::to_string(logged_class));
  h.checker.expect(locs.count(state.loc) == 1, h.cycle(), prefix + "log location " + hex(state.loc));
  h.checker.expect(state.addr == 0, h.cycle(), prefix + "log address not zero");
}

}  // namespace

// Corrected and uncorrectable lanes in one beat, and more than seven errors
// of one class in one cycle from the four banks. Each flipped word is read
// exactly once, so every count follows from the flips alone.
bool test_ras_collisions(Harness &h) {
  VrfMacros vrf;
  if (!secded_begin(h, vrf, nullptr)) return false;
  std::vector<Word> words;

  // One corrected and one uncorrectable lane in a beat of v1. Only the
  // VRF_CE interrupt is enabled, so the interrupt shows the second class.
  for (unsigned corrected : {1u, 3u}) {
    h.apb_write(NCV_RAS_IRQ_ENABLE_OFFSET, 1u << NCV_RAS_CLASS_VRF_CE);
    if (!write_sources(h, vrf, 1, words)) return false;
    std::vector<Word> beat = beat_words(words[h.rng.below(words.size())]);
    for (size_t k = beat.size(); k > 1; k--) std::swap(beat[k - 1], beat[h.rng.below(k)]);
    for (unsigned k = 0; k < corrected; k++) flip_corrected(h, vrf, beat[k]);
    flip_uncorrectable(h, vrf, beat[corrected]);
    std::printf("preg %u beat %u: %u corrected lanes, uncorrectable lane %u\n", beat[0].preg,
                beat[0].beat, corrected, beat[corrected].lane);
    h.hw_error_expected.insert(h.program.size());
    h.program.push_back({make(opv(kVadd, IVI, 2, 1, 0), 64, 0, 8)});
    h.run_until_done();
    if (h.checker.failed()) return false;
    RasState state = read_ras(h);
    check_counts(h, state, corrected, 1, NCV_RAS_CLASS_VRF_UE, {beat[corrected].log_loc()},
                 corrected == 1 ? "one CE and one UE lane" : "three CE and one UE lane");
    h.checker.expect(h.ras_irq(), h.cycle(), "ras_irq_o low with VRF_CE enabled and a CE lane counted");
    clear_ras(h);
    h.step();
    h.checker.expect(!h.ras_irq(), h.cycle(), "ras_irq_o high after the status is cleared");
  }
  h.apb_write(NCV_RAS_IRQ_ENABLE_OFFSET, NCV_RAS_CLASS_MASK);

  // Sixteen corrected words over the four banks, read by one vadd.vv
  if (!write_sources(h, vrf, 2, words)) return false;
  std::set<unsigned> first_read;
  for (const Word &word : words) {
    flip_corrected(h, vrf, word);
    if (word.beat == 0 && word.lane == 0) first_read.insert(word.log_loc());
  }
  h.program.push_back({make(opv(kVadd, IVV, 3, 1, 2), 64, 0, 8)});
  h.run_until_done();
  if (h.checker.failed()) return false;
  RasState state = read_ras(h);
  check_counts(h, state, 16, 0, NCV_RAS_CLASS_VRF_CE, first_read, "16 corrected words");
  clear_ras(h);

  // Ten uncorrectable words of the sixteen
  if (!write_sources(h, vrf, 2, words)) return false;
  for (size_t k = words.size(); k > 1; k--) std::swap(words[k - 1], words[h.rng.below(k)]);
  std::set<unsigned> lowest;
  std::map<unsigned, unsigned> lowest_lane;  // beat key to its lowest flipped lane
  for (unsigned k = 0; k < 10; k++) {
    flip_uncorrectable(h, vrf, words[k]);
    unsigned key = words[k].preg * 2 + words[k].beat;
    auto     it  = lowest_lane.find(key);
    if (it == lowest_lane.end() || words[k].lane < it->second) lowest_lane[key] = words[k].lane;
  }
  for (auto &entry : lowest_lane) lowest.insert(((entry.first / 2) << 3) | ((entry.first % 2) << 2) | entry.second);
  h.hw_error_expected.insert(h.program.size());
  h.program.push_back({make(opv(kVadd, IVV, 3, 1, 2), 64, 0, 8)});
  h.run_until_done();
  if (h.checker.failed()) return false;
  state = read_ras(h);
  check_counts(h, state, 0, 10, NCV_RAS_CLASS_VRF_UE, lowest, "10 uncorrectable words");
  clear_ras(h);
  h.final_checks();
  return !h.checker.failed();
}

namespace {

// ----------------------------------------------------------------------------
// Random FP with every FP reduction
// ----------------------------------------------------------------------------

const uint64_t kSpecial64[] = {
    0x0000000000000000ull, 0x8000000000000000ull, 0x7ff0000000000000ull, 0xfff0000000000000ull,
    0x7ff8000000000000ull, 0x7ff8000000000abcull, 0xfff4000000000001ull, 0x7ff0000000000001ull,
    0x0000000000000001ull, 0x800fffffffffffffull, 0x0010000000000000ull, 0x8010000000000000ull,
    0x7fefffffffffffffull, 0xffefffffffffffffull, 0x3ff0000000000000ull, 0xbff0000000000000ull,
    0x4340000000000000ull, 0xc340000000000000ull, 0x3ca0000000000000ull};

const uint32_t kSpecial32[] = {0x00000000, 0x80000000, 0x7f800000, 0xff800000, 0x7fc00000,
                               0x7fc00abc, 0xffa00001, 0x7f800001, 0x00000001, 0x807fffff,
                               0x00800000, 0x80800000, 0x7f7fffff, 0xff7fffff, 0x3f800000,
                               0xbf800000, 0x4b800000, 0xcb800000, 0x33800000};

uint64_t special_or_random(Rng &rng) {
  constexpr size_t n64 = sizeof(kSpecial64) / sizeof(kSpecial64[0]);
  constexpr size_t n32 = sizeof(kSpecial32) / sizeof(kSpecial32[0]);
  auto half = [&]() -> uint64_t {
    if (rng.chance(0.5)) return kSpecial32[rng.below(n32)];
    return (uint64_t(0x38 + rng.below(0x10)) << 23 | (rng.next() & 0x7fffff)) ^ (rng.chance(0.5) ? 0x80000000 : 0);
  };
  switch (rng.below(4)) {
    case 0: return kSpecial64[rng.below(n64)];
    case 1: return half() | (half() << 32);
    case 2: return (uint64_t(0x3f0 + rng.below(0x20)) << 52 | (rng.next() >> 12)) ^ (rng.chance(0.5) ? 1ull << 63 : 0);
    default: return rng.next();
  }
}

// Fills every register with special values and random numbers: vmv.v.x,
// then eight vslide1down.vx shifts at SEW 64
void init_special(Harness &h) {
  for (unsigned reg = 0; reg < 32; reg++) {
    h.program.push_back({make(opv(kVmv, IVX, reg, 0, 10), 64, 0, 8, false, false, special_or_random(h.rng))});
    for (unsigned element = 0; element < 8; element++)
      h.program.push_back({make(opv(kVslide1down, MVX, reg, reg, 10), 64, 0, 8, false, false,
                                special_or_random(h.rng))});
  }
}

// Reads every register back through vmv.x.s and an in-place vslidedown
void dump_scalar(Harness &h) {
  for (unsigned reg = 0; reg < 32; reg++)
    for (unsigned element = 0; element < 8; element++) {
      h.program.push_back({make(opv(kVmvxs, MVV, 10, reg, 0x00), 64, 0, 8)});
      h.program.push_back({make(opv(kVslidedown, IVI, reg, reg, 1), 64, 0, 8)});
    }
}

// Arithmetic between the reductions, so their sources come from the FP pipes
ncv::Request random_fp_arith(Rng &rng) {
  static const unsigned kOps[] = {0x00, 0x02, 0x04, 0x06, 0x08, 0x24, 0x28, 0x2c, 0x30, 0x38, 0x3c};
  for (;;) {
    unsigned     sew  = rng.chance(0.5) ? 32 : 64;
    int          lmul = int(rng.range(0, 3)) - (sew == 32 && rng.chance(0.2) ? 1 : 0);
    unsigned     f6   = kOps[rng.below(sizeof(kOps) / sizeof(kOps[0]))];
    ncv::Request r    = make(opv(f6, rng.chance(0.7) ? FVV : FVF, unsigned(rng.below(32)),
                                 unsigned(rng.below(32)), unsigned(rng.below(32)), rng.chance(0.7)),
                             sew, lmul, 0, rng.chance(0.5), rng.chance(0.5));
    r.vl  = rng.chance(0.5) ? ncv::vlmax(r.vtype) : rng.range(1, ncv::vlmax(r.vtype));
    r.frm = unsigned(rng.below(5));
    r.rs1 = sew == 32 ? (0xffffffff00000000ull | (special_or_random(rng) & 0xffffffff)) : special_or_random(rng);
    ncv::Decoded d = ncv::decode(r.insn, r.vtype, r.frm);
    if (d.legal && d.modeled) return r;
  }
}

struct ReductionShape {
  unsigned funct6;
  unsigned sew;
  int      lmul;
  bool     masked;
};

// One FP reduction of the given shape with random registers, vl and frm
ncv::Request random_reduction(Rng &rng, const ReductionShape &shape, unsigned frm) {
  for (;;) {
    unsigned regs = shape.lmul > 0 ? 1u << shape.lmul : 1;
    unsigned vs2  = unsigned(rng.below(32 / regs)) * regs;
    ncv::Request r = make(opv(shape.funct6, FVV, unsigned(rng.below(32)), vs2, unsigned(rng.below(32)),
                              !shape.masked),
                          shape.sew, shape.lmul, 0, rng.chance(0.5), rng.chance(0.5));
    unsigned vlmax = ncv::vlmax(r.vtype);
    switch (rng.below(4)) {
      case 0: r.vl = vlmax; break;
      case 1: r.vl = rng.range(1, std::min(vlmax, 9u)); break;
      default: r.vl = rng.range(1, vlmax); break;
    }
    r.frm = frm;
    ncv::Decoded d = ncv::decode(r.insn, r.vtype, r.frm);
    if (d.legal) return r;
  }
}

bool is_fp_reduction(const ncv::Decoded &d) {
  return d.kind == ncv::Kind::FpArith &&
         (d.funct6 == kVfredusum || d.funct6 == kVfredosum || d.funct6 == kVfredmin ||
          d.funct6 == kVfredmax || d.funct6 == kVfwredusum || d.funct6 == kVfwredosum);
}

// Every FP reduction at SEW 32 and 64, every legal LMUL, masked and unmasked,
// and each of them under every rounding mode, between random FP arithmetic
// on special values. Expected values come from the model, which folds the
// unordered forms in the unit's documented order.
bool run_fp_reductions(Harness &h) {
  core_map(h);
  init_special(h);
  const unsigned sums[]   = {kVfredusum, kVfredosum, kVfredmin, kVfredmax};
  const unsigned widens[] = {kVfwredusum, kVfwredosum};
  std::vector<ReductionShape> shapes;
  for (bool masked : {false, true}) {
    for (unsigned f6 : sums)
      for (unsigned sew : {32u, 64u})
        for (int lmul = sew == 32 ? -1 : 0; lmul <= 3; lmul++) shapes.push_back({f6, sew, lmul, masked});
    for (unsigned f6 : widens)
      for (int lmul = -1; lmul <= 3; lmul++) shapes.push_back({f6, 32, lmul, masked});
  }
  std::vector<ncv::Request> reductions;
  for (const ReductionShape &shape : shapes)
    reductions.push_back(random_reduction(h.rng, shape, unsigned(h.rng.below(5))));
  for (unsigned f6 : {kVfredusum, kVfredosum, kVfredmin, kVfredmax, kVfwredusum, kVfwredosum})
    for (unsigned frm = 0; frm < 5; frm++) {
      ReductionShape shape{f6, f6 >= 0x30 || h.rng.chance(0.5) ? 32u : 64u, int(h.rng.range(0, 3)),
                           h.rng.chance(0.5)};
      reductions.push_back(random_reduction(h.rng, shape, frm));
    }
  const size_t bins = shapes.size() + 30;
  for (size_t k = reductions.size(); k > 1; k--) std::swap(reductions[k - 1], reductions[h.rng.below(k)]);
  for (const ncv::Request &reduction : reductions) {
    h.program.push_back({reduction});
    unsigned filler = unsigned(h.rng.below(3));
    for (unsigned k = 0; k < filler; k++) h.program.push_back({random_fp_arith(h.rng)});
    if (h.rng.chance(0.1))
      h.program.push_back({make(opv(kVmv, IVX, unsigned(h.rng.below(32)), 0, 10), 64, 0, 8, false, false,
                                special_or_random(h.rng))});
  }
  dump_scalar(h);

  // Shapes and rounding modes that completed without an exception
  std::set<std::string> done;
  unsigned              executed = 0;
  h.after_commit = [&](size_t prog, const ncv::Completion &) {
    const ncv::Request &r = h.program[prog].request;
    ncv::Decoded        d = ncv::decode(r.insn, r.vtype, r.frm);
    if (!is_fp_reduction(d)) return;
    executed++;
    done.insert(d.name + " e" + std::to_string(r.vtype.sew()) + " lmul " +
                std::to_string(r.vtype.lmul_log2()) + (d.vm ? "" : " masked"));
    done.insert(d.name + " frm " + std::to_string(r.frm));
  };
  if (!start(h)) return false;
  h.run_until_done();
  h.after_commit = nullptr;
  if (!h.checker.failed()) h.final_checks();
  std::printf("FP reductions: %zu in the program, %u executed, %zu of %zu shape and rounding-mode bins\n",
              reductions.size(), executed, done.size(), bins);
  h.checker.expect(done.size() == bins, h.cycle(),
                   "FP reduction bins not all executed (" + std::to_string(done.size()) + " of " +
                       std::to_string(bins) + ")");
  return !h.checker.failed();
}

}  // namespace

bool test_random_fp_reduction(Harness &h) { return run_fp_reductions(h); }

// The same program with predicted branches and wrong-path FP reductions and
// arithmetic, so kills reach the FP adder of the permutation unit in every
// stage
bool test_random_fp_reduction_spec(Harness &h) {
  h.host.branch_rate = 0.15;
  h.wrong_path = [&h]() {
    if (h.rng.chance(0.5)) return random_fp_arith(h.rng);
    ReductionShape shape{h.rng.chance(0.5) ? kVfredusum : kVfredosum, h.rng.chance(0.5) ? 32u : 64u,
                         int(h.rng.range(0, 3)), h.rng.chance(0.5)};
    return random_reduction(h.rng, shape, unsigned(h.rng.below(5)));
  };
  bool passed = run_fp_reductions(h);
  h.print_host_cycles();
  return passed;
}

// As random_fp_reduction_spec, with kill-all at random cycles as well
bool test_random_fp_reduction_kill_all(Harness &h) {
  h.host.kill_all_rate = 0.002;
  bool passed          = test_random_fp_reduction_spec(h);
  std::printf("dispatches withdrawn after a kill-all: %u, taken in its cycle: %u\n",
              h.withdrawn_count(), h.kill_all_dispatches);
  return passed;
}

}  // namespace tb

// ============================================================================
// tb_tests_idle.cpp
// Held address channels, memory idle and expired reads
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <functional>
#include <iterator>
#include <string>
#include <vector>

#include "ncv_encode.h"
#include "ncv_ras_regs.h"
#include "tb_harness.h"
#include "tb_tests.h"

namespace tb {

using namespace ncv::enc;

namespace {

// ----------------------------------------------------------------------------
// Address map
// ----------------------------------------------------------------------------

constexpr uint64_t kData      = 0x80000000ull;  // 64 KiB of operands
constexpr uint64_t kDataPhys  = 0x1280000000ull;
constexpr uint64_t kDataBytes = 64 * 1024;
constexpr uint64_t kInit      = 0x81000000ull;  // register images and masks
constexpr uint64_t kInitBytes = 0x4000;
constexpr uint64_t kDump      = 0x98000000ull;  // register dumps
constexpr uint64_t kDumpBytes = 0x10000;

constexpr uint64_t kLoads  = kData + 0x1000;  // held loads
constexpr uint64_t kStoreA = kData + 0x2000;  // store with AW held
constexpr uint64_t kStoreB = kData + 0x3000;  // store after the unit reset
constexpr uint64_t kOlder  = kData + 0x4000;  // L0
constexpr uint64_t kFill   = kData + 0x5000;  // seven strided fillers of 1 KiB
constexpr uint64_t kBurst  = kData + 0x7000;  // four-beat filler
constexpr uint64_t kYoung  = kData + 0x8000;  // L6
constexpr uint64_t kMask   = kInit + 0x2000;

constexpr uint64_t kBlock = 32;

// ----------------------------------------------------------------------------
// Timing
// ----------------------------------------------------------------------------

constexpr uint32_t kShortLimit   = 1;     // ticks, an ID expires in 16 to 32 cycles
constexpr unsigned kHeldCycles   = 600;   // address channel held after the commit
constexpr unsigned kDrainWait    = 4000;  // cycles for a released transaction to end
constexpr unsigned kReadyWait    = 200;
constexpr unsigned kResetCycles  = 4;     // unit-only reset
constexpr unsigned kStoreSettle  = 3;     // memory idle is not valid for two cycles

constexpr uint32_t kRowLimit     = 16;    // ticks, an ID expires 256 to 512 cycles after its AR
constexpr unsigned kFastLatency  = 10;
constexpr uint64_t kOlderRelease = 2000;  // L0's AR to its last two beats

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

uint64_t physical(uint64_t vaddr) { return kDataPhys + (vaddr - kData); }

void map_memory(Harness &h) {
  h.pages.map(kData, kDataPhys, kDataBytes, PAGE_4K);
  h.pages.map(kInit, kInit, kInitBytes, PAGE_4K);
  h.pages.map(kDump, kDump, kDumpBytes, PAGE_4K);
  h.preload(kData, random_bytes(h.rng, kDataBytes));
}

bool wait_for(Harness &h, unsigned limit, const std::function<bool()> &done) {
  for (unsigned k = 0; k < limit; k++) {
    if (done()) return true;
    h.step();
  }
  return done();
}

bool start(Harness &h) {
  h.new_program();
  h.reset(8, true);
  bool ready = h.wait_ready(kReadyWait);
  h.checker.expect(ready, h.cycle(), "dispatch ready after reset");
  return ready;
}

// ----------------------------------------------------------------------------
// Address channel watch
// ----------------------------------------------------------------------------

// An address held by the interconnect must stay valid and unchanged until
// its handshake, also across a unit-only reset, because the interconnect is
// not reset with the unit. Memory idle must stay low while it waits.
struct AddressWatch {
  std::string channel;  // "AR" or "AW"
  uint64_t    idle_from = 0;

  bool     waiting      = false;
  unsigned id           = 0;
  uint64_t addr         = 0;
  unsigned len          = 0;
  unsigned handshakes   = 0;
  uint64_t waited       = 0;
  unsigned dropped      = 0;
  uint64_t idle_cycles  = 0;
  uint64_t first_idle   = 0;
  uint64_t last_taken   = 0;

  void attach(Harness &h) {
    auto sample = [this, &h](bool valid, bool ready, unsigned new_id, uint64_t new_addr,
                             unsigned new_len) {
      this->sample(h, valid, ready, new_id, new_addr, new_len);
    };
    if (channel == "AR") h.on_ar_channel = sample;
    else h.on_aw_channel = sample;
  }

  void detach(Harness &h) {
    if (channel == "AR") h.on_ar_channel = nullptr;
    else h.on_aw_channel = nullptr;
  }

  void sample(Harness &h, bool valid, bool ready, unsigned new_id, uint64_t new_addr,
              unsigned new_len) {
    if (waiting && (!valid || new_id != id || new_addr != addr || new_len != len)) {
      std::string what = !valid ? channel + "VALID fell" : channel + " changed";
      if (!dropped++)
        h.checker.fail(h.cycle(), what + " without a handshake (" + channel + "ID " +
                                      std::to_string(id) + ", address " + hex(addr) + ", valid " +
                                      std::to_string(waited) + " cycles)");
    }
    if (valid && ready) {
      handshakes++;
      last_taken = h.cycle();
    }
    bool was_waiting = waiting;
    waiting          = valid && !ready;
    if (!waiting) {
      waited = 0;
      return;
    }
    if (!was_waiting || new_id != id || new_addr != addr) waited = 0;
    id   = new_id;
    addr = new_addr;
    len  = new_len;
    waited++;
    check_idle(h);
  }

  // Also called by the host before a unit reset
  void check_idle(Harness &h) {
    if (!waiting || !h.mem_idle() || h.cycle() < idle_from) return;
    if (!idle_cycles++) {
      first_idle = h.cycle();
      h.checker.fail(h.cycle(), "mem_idle_o high while " + channel + "VALID waits for " + channel +
                                    "READY (" + channel + "ID " + std::to_string(id) +
                                    ", address " + hex(addr) + ")");
    }
  }

  void report(const std::string &what) const {
    std::printf("%s: %u %s handshakes, dropped %u times, memory idle in %llu waiting cycles "
                "from %llu\n",
                what.c_str(), handshakes, channel.c_str(), dropped,
                (unsigned long long)idle_cycles, (unsigned long long)first_idle);
  }
};

// ----------------------------------------------------------------------------
// RAS block
// ----------------------------------------------------------------------------

struct RasCounts {
  uint32_t rd_timeout  = 0;
  uint32_t wr_timeout  = 0;
  uint32_t late        = 0;
  uint32_t unexpected  = 0;
  uint32_t quarantined = 0;
  uint32_t log_status  = 0;
  uint32_t log_loc     = 0;

  unsigned logged_class() const {
    return (log_status & NCV_RAS_LOG_CLASS_MASK) >> NCV_RAS_LOG_CLASS_SHIFT;
  }
};

// Read a few cycles after the last event, which the block counts one cycle
// after it arrives
RasCounts read_ras(Harness &h) {
  for (unsigned k = 0; k < 4; k++) h.step();
  RasCounts seen;
  seen.rd_timeout  = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_RD_TIMEOUT));
  seen.wr_timeout  = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_WR_TIMEOUT));
  seen.late        = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_LATE_RSP));
  seen.unexpected  = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_UNEXP_RSP));
  seen.quarantined = h.apb_read(NCV_RAS_QUARANTINED_OFFSET);
  seen.log_status  = h.apb_read(NCV_RAS_LOG_STATUS_OFFSET);
  seen.log_loc     = h.apb_read(NCV_RAS_LOG_LOC_OFFSET);
  std::printf("RAS: RD_TIMEOUT %u, WR_TIMEOUT %u, LATE_RSP %u, UNEXP_RSP %u, QUARANTINED %u, "
              "log %03x loc %u\n",
              seen.rd_timeout, seen.wr_timeout, seen.late, seen.unexpected, seen.quarantined,
              seen.log_status, seen.log_loc);
  return seen;
}

void expect_count(Harness &h, const std::string &what, const char *name, uint32_t seen,
                  uint32_t expected) {
  h.checker.expect(seen == expected, h.cycle(),
                   what + ": " + name + " " + std::to_string(seen) + ", expected " +
                       std::to_string(expected));
}

// ----------------------------------------------------------------------------
// Held AR
// ----------------------------------------------------------------------------

// vle64.v v8 at vl 8 whose AR the interconnect leaves waiting. The read
// expires and the load traps with a load access fault at element 0, which
// the host commits without a restart.
bool ar_held_start(Harness &h, AddressWatch &watch, uint64_t &base) {
  map_memory(h);
  if (!start(h)) return false;
  h.apb_write(NCV_RAS_WDOG_LIMIT_OFFSET, kShortLimit);

  base = kLoads + 128 * h.rng.below(16);
  for (uint64_t offset = 0; offset < 64; offset += kBlock)
    h.phys.lost_blocks.insert(physical(base + offset));
  h.no_restart.insert(0);
  h.program.push_back({make(load(64, 8, 10), 64, 0, 8, false, false, base)});
  h.hold_ar_ready = true;
  watch.attach(h);
  h.traps.clear();
  h.run_until_done();

  bool fault = h.traps.size() == 1 && h.traps[0].prog == 0 &&
               h.traps[0].cause == ncv::CAUSE_LOAD_ACCESS && h.traps[0].vstart == 0;
  h.checker.expect(fault, h.cycle(), "no load access fault at element 0 with the AR held");
  std::printf("load at %s committed at cycle %llu, AR waiting %d (ARID %u) for %llu cycles\n",
              hex(base).c_str(), (unsigned long long)h.cycle(), int(watch.waiting), watch.id,
              (unsigned long long)watch.waited);

  // The access fault is reported, so the read is answered normally once
  // the interconnect takes it
  for (uint64_t offset = 0; offset < 64; offset += kBlock)
    h.phys.lost_blocks.erase(physical(base + offset));
  return fault;
}

bool ar_held(Harness &h, bool unit_reset) {
  AddressWatch watch;
  watch.channel = "AR";
  uint64_t base = 0;
  if (!ar_held_start(h, watch, base)) {
    watch.detach(h);
    h.hold_ar_ready = false;
    return false;
  }

  if (!unit_reset) {
    for (unsigned k = 0; k < kHeldCycles; k++) h.step();
    RasCounts held = read_ras(h);
    expect_count(h, "AR held", "RD_TIMEOUT", held.rd_timeout, 1);
    expect_count(h, "AR held", "QUARANTINED", held.quarantined, 1);
    h.checker.expect(watch.waiting && watch.handshakes == 0, h.cycle(),
                     "ARVALID low after " + std::to_string(kHeldCycles) +
                         " cycles with ARREADY held, expected the expired read's AR waiting");
    h.hold_ar_ready = false;
    bool drained    = wait_for(h, kDrainWait, [&]() {
      return watch.handshakes > 0 && h.reads_outstanding() == 0 && h.mem_idle();
    });
    h.checker.expect(drained, h.cycle(), "expired read's AR not taken and answered");
    RasCounts late = read_ras(h);
    expect_count(h, "after the late response", "LATE_RSP", late.late, 1);
    expect_count(h, "after the late response", "UNEXP_RSP", late.unexpected, 0);
    expect_count(h, "after the late response", "QUARANTINED", late.quarantined, 0);
    watch.report("AR held");
    watch.detach(h);
    return !h.checker.failed();
  }

  // The host resets the unit at the first cycle of memory idle. ARREADY
  // rises after kHeldCycles if memory idle is still low then.
  uint64_t released  = 0;
  bool     idle      = wait_for(h, kHeldCycles, [&]() { return h.mem_idle(); });
  if (!idle) {
    h.hold_ar_ready = false;
    released        = h.cycle();
    idle            = wait_for(h, kDrainWait, [&]() { return h.mem_idle(); });
  }
  h.checker.expect(idle, h.cycle(), "memory never idle after the expired load");
  watch.check_idle(h);
  std::printf("unit reset at cycle %llu, AR waiting %d (ARID %u), ARREADY released at %llu\n",
              (unsigned long long)h.cycle(), int(watch.waiting), watch.id,
              (unsigned long long)released);
  h.reset(kResetCycles, false);
  h.hold_ar_ready = false;
  h.checker.expect(h.wait_ready(kReadyWait), h.cycle(), "dispatch ready after the unit reset");
  wait_for(h, kDrainWait, [&]() { return h.reads_outstanding() == 0 && !watch.waiting; });
  for (unsigned k = 0; k < kHeldCycles; k++) h.step();

  h.checker.expect(watch.handshakes > 0, h.cycle(),
                   "AR of the expired read never taken, so its ID never leaves quarantine");
  RasCounts after = read_ras(h);
  expect_count(h, "after the unit reset", "UNEXP_RSP", after.unexpected, 0);
  expect_count(h, "after the unit reset", "QUARANTINED", after.quarantined, 0);
  watch.report("AR held, unit reset");
  watch.detach(h);
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Held AW with its W beats taken
// ----------------------------------------------------------------------------

struct AwHeld {
  uint64_t             a = 0;
  uint64_t             b = 0;
  std::vector<uint8_t> first;   // v8
  std::vector<uint8_t> second;  // v16 as stored to B
};

// Bytes at address against expected, with the elements that hold other
// instead, for a store of v8's data in the wrong place
unsigned compare_store(Harness &h, uint64_t address, const std::vector<uint8_t> &expected,
                       const std::vector<uint8_t> *other, const std::string &what) {
  unsigned differ = 0;
  unsigned foreign = 0;
  for (unsigned k = 0; k < 64; k++) {
    uint8_t seen = h.phys.read8(physical(address + k));
    if (seen != expected[k] && differ++ < 4)
      h.checker.fail(h.cycle(), what + " byte " + std::to_string(k) + " at " +
                                    hex(address + k) + " holds " + hex(seen) + ", expected " +
                                    hex(expected[k]));
    if (other && seen != expected[k] && seen == (*other)[k]) foreign++;
  }
  h.checker.expect(!other || foreign == 0, h.cycle(),
                   what + ": " + std::to_string(foreign) + " of 64 bytes hold v8's data");
  std::printf("%s: %u of 64 bytes differ, %u hold v8's data\n", what.c_str(), differ, foreign);
  return differ;
}

bool aw_held(Harness &h, bool unit_reset) {
  map_memory(h);
  AwHeld stores;
  stores.a      = kStoreA + 128 * h.rng.below(16);
  stores.b      = kStoreB + 128 * h.rng.below(16);
  stores.first  = random_bytes(h.rng, 64);
  stores.second = random_bytes(h.rng, 64);
  h.preload(kInit, stores.first);
  h.preload(kInit + 64, random_bytes(h.rng, 64));
  h.preload(kInit + 128, stores.second);

  if (!start(h)) return false;
  h.program.push_back({make(load_whole(64, 8, 10, 1), 64, 0, 0, false, false, kInit)});
  h.program.push_back({make(load_whole(64, 16, 10, 1), 64, 0, 0, false, false, kInit + 64)});
  h.run_until_done();
  if (h.checker.failed()) return false;

  // vse64.v v8 with AWREADY low and WREADY high
  AddressWatch watch;
  watch.channel = "AW";
  watch.idle_from = UINT64_MAX;
  h.apb_write(NCV_RAS_WDOG_LIMIT_OFFSET, kShortLimit);
  h.new_program();
  h.axi.w_ready    = 1.0;
  h.hold_aw_ready  = true;
  uint64_t committed = 0;
  h.after_commit = [&](size_t prog, const ncv::Completion &) {
    if (prog == 0) {
      committed       = h.cycle();
      watch.idle_from = committed + 2;
    }
  };
  watch.attach(h);
  h.program.push_back({make(store(64, 8, 10), 64, 0, 8, false, false, stores.a)});
  h.run_until_done();
  h.after_commit = nullptr;
  for (unsigned k = 0; k < kStoreSettle; k++) h.step();

  if (!unit_reset) {
    for (unsigned k = 0; k < kHeldCycles; k++) h.step();
    std::printf("store to %s committed at %llu, AW waiting %d (AWID %u), %u W beats taken\n",
                hex(stores.a).c_str(), (unsigned long long)committed, int(watch.waiting), watch.id,
                h.w_beats_waiting());
    h.checker.expect(watch.waiting && watch.handshakes == 0, h.cycle(),
                     "AWVALID low after " + std::to_string(kHeldCycles) +
                         " cycles with AWREADY held, expected the store's AW waiting");
    h.hold_aw_ready = false;
    bool drained    = wait_for(h, kDrainWait, [&]() {
      return watch.handshakes > 0 && h.idle() && h.mem_idle();
    });
    h.checker.expect(drained, h.cycle(), "store's AW not taken and answered");
    compare_store(h, stores.a, stores.first, nullptr, "memory at A after vse64.v v8");
    RasCounts seen = read_ras(h);
    expect_count(h, "after the B response", "LATE_RSP", seen.late, seen.wr_timeout);
    expect_count(h, "after the B response", "UNEXP_RSP", seen.unexpected, 0);
    expect_count(h, "after the B response", "QUARANTINED", seen.quarantined, 0);
    watch.report("AW held");
    watch.detach(h);
    h.final_checks();
    return !h.checker.failed();
  }

  // Unit-only reset at the first cycle of memory idle, AWREADY normal after
  // it or after kHeldCycles
  uint64_t released = 0;
  bool     idle     = wait_for(h, kHeldCycles, [&]() { return h.mem_idle(); });
  if (!idle) {
    h.hold_aw_ready = false;
    released        = h.cycle();
    idle            = wait_for(h, kDrainWait, [&]() { return h.mem_idle(); });
  }
  h.checker.expect(idle, h.cycle(), "memory never idle after the store");
  watch.check_idle(h);
  std::printf("store to %s committed at %llu, unit reset at %llu with AW waiting %d (AWID %u) "
              "and %u W beats taken, AWREADY released at %llu\n",
              hex(stores.a).c_str(), (unsigned long long)committed, (unsigned long long)h.cycle(),
              int(watch.waiting), watch.id, h.w_beats_waiting(), (unsigned long long)released);
  h.reset(kResetCycles, false);
  h.hold_aw_ready = false;
  h.checker.expect(h.wait_ready(kReadyWait), h.cycle(), "dispatch ready after the unit reset");

  // The reset cleared the register file, so v16 is loaded again
  h.new_program();
  h.program.push_back({make(load_whole(64, 16, 10, 1), 64, 0, 0, false, false, kInit + 128)});
  h.program.push_back({make(store(64, 16, 10), 64, 0, 8, false, false, stores.b)});
  h.run_until_done();
  for (unsigned k = 0; k < kStoreSettle; k++) h.step();
  bool drained = wait_for(h, kDrainWait, [&]() { return h.idle() && h.mem_idle(); });
  h.checker.expect(drained, h.cycle(), "writes not all answered after the unit reset");
  compare_store(h, stores.a, stores.first, nullptr, "memory at A after vse64.v v8");
  compare_store(h, stores.b, stores.second, &stores.first, "memory at B after vse64.v v16");
  RasCounts seen = read_ras(h);
  expect_count(h, "after the unit reset", "UNEXP_RSP", seen.unexpected, 0);
  expect_count(h, "after the unit reset", "QUARANTINED", seen.quarantined, 0);
  watch.report("AW held, unit reset");
  watch.detach(h);
  h.final_checks();
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Expired read of an older load whose rows are reused
// ----------------------------------------------------------------------------

// Latency of the filler reads and hold of L6's read. Both stay under one
// limit (256 cycles) with the 49 cycles that RREADY may be held, so that no
// ID but L0's can expire. Slower fillers send L6's AR later, so that its
// read is owed when L0's expires.
struct RowRound {
  unsigned filler;
  unsigned young;
};

const RowRound kRowRounds[] = {
    {kFastLatency, 200}, {150, 200}, {200, 160}, {200, 180}, {200, 200},
};

struct RowEvents {
  uint64_t expiry = 0;  // first cycle of the interrupt, two after the event
};

bool row_round(Harness &h, const RowRound &round, unsigned &pending_rounds) {
  std::printf("-- fillers answered in %u cycles, L6 in %u\n", round.filler, round.young);
  std::string what = "fillers " + std::to_string(round.filler) + ", L6 " +
                     std::to_string(round.young);
  uint64_t failures = h.checker.failures;
  h.read_holds.clear();
  h.traps.clear();
  if (!start(h)) return false;
  h.apb_write(NCV_RAS_IRQ_ENABLE_OFFSET, 1u << NCV_RAS_CLASS_RD_TIMEOUT);

  // v0 with elements 0 to 7 set, v8 to v31 from an image
  std::vector<uint8_t> mask(64, 0);
  mask[0] = 0xff;
  h.preload(kMask, mask);
  h.preload(kInit, random_bytes(h.rng, 32 * 64));
  h.program.push_back({make(load_whole(8, 0, 10, 1), 64, 0, 0, false, false, kMask)});
  for (unsigned reg = 8; reg < 32; reg += 8)
    h.program.push_back({make(load_whole(64, reg, 10, 8), 64, 0, 0, false, false,
                              kInit + 64 * reg)});
  h.run_until_done();
  if (h.checker.failures != failures) return false;

  // L0, seven vlse64.v and a four-beat vle64.v that take the other rows,
  // then L6, then dumps of every destination
  h.apb_write(NCV_RAS_WDOG_LIMIT_OFFSET, kRowLimit);
  h.new_program();
  uint64_t a0 = kOlder + 128 * h.rng.below(8);
  uint64_t a2 = kYoung + 128 * h.rng.below(8) + 64 * h.rng.below(2);
  const size_t older = h.program.size();
  h.program.push_back({make(load(64, 8, 10, UNIT, 0, false), 64, 1, 16, false, false, a0)});
  for (unsigned k = 0; k < 7; k++)
    h.program.push_back({make(load(64, 16 + k, 11, STRIDED, 13), 64, 0, 8, false, false,
                              kFill + 1024 * k + 8 * h.rng.below(16), 128)});
  h.program.push_back({make(load(64, 24, 11), 64, 1, 16, false, false, kBurst)});
  const size_t young = h.program.size();
  h.program.push_back({make(load(64, 12, 12), 64, 0, 8, false, false, a2)});
  const unsigned dumped[] = {8, 9, 12, 16, 17, 18, 19, 20, 21, 22, 24, 25};
  for (unsigned k = 0; k < std::size(dumped); k++)
    h.program.push_back({make(store_whole(dumped[k], 10, 1), 64, 0, 0, false, false,
                              kDump + 64 * k)});

  h.read_latency = [&](unsigned, uint64_t addr, unsigned) {
    bool filler = (addr >= physical(kFill) && addr < physical(kFill + 0x2000));
    return filler ? round.filler : kFastLatency;
  };
  ReadHold older_hold;
  older_hold.paddr       = physical(a0);
  older_hold.bytes       = 128;
  older_hold.after_beats = 2;
  const size_t older_rule = h.hold_read(older_hold);
  ReadHold young_hold;
  young_hold.paddr = physical(a2);
  young_hold.bytes = 64;
  young_hold.delay = round.young;
  const size_t young_rule = h.hold_read(young_hold);

  RowEvents events;
  unsigned  older_beats = 0;
  uint64_t  older_early = 0;
  h.on_read_beat = [&](unsigned id, uint64_t, bool) {
    const ReadHold &rule = h.read_holds[older_rule];
    if (rule.taken && !rule.released && id == rule.id && ++older_beats == 2)
      older_early = h.cycle();
  };
  // Events printed as they happen, because a design assertion ends the run
  unsigned l0_seen = 0;
  unsigned l6_seen = 0;
  h.on_sample = [&]() {
    const ReadHold &rule  = h.read_holds[older_rule];
    const ReadHold &l6    = h.read_holds[young_rule];
    unsigned        l0_at = rule.taken + rule.answered;
    unsigned        l6_at = l6.taken + l6.answered;
    if (l0_at != l0_seen || l6_at != l6_seen)
      std::printf("cycle %llu: L0 ARID %u taken %u answered %u, L6 ARID %u taken %u answered %u\n",
                  (unsigned long long)h.cycle(), rule.id, rule.taken, rule.answered, l6.id,
                  l6.taken, l6.answered);
    l0_seen = l0_at;
    l6_seen = l6_at;
    if (!events.expiry && h.ras_irq()) {
      events.expiry = h.cycle();
      std::printf("cycle %llu: RD_TIMEOUT interrupt\n", (unsigned long long)h.cycle());
    }
    if (rule.taken && !rule.released && h.cycle() >= rule.ar_cycle + kOlderRelease) {
      std::printf("cycle %llu: L0's last two beats offered\n", (unsigned long long)h.cycle());
      h.release_read(older_rule);
    }
  };
  h.run_until_done();
  wait_for(h, kOlderRelease + kDrainWait, [&]() {
    return h.read_holds[older_rule].answered > 0 && h.reads_outstanding() == 0 && h.mem_idle();
  });
  h.on_sample    = nullptr;
  h.on_read_beat = nullptr;
  h.read_latency = nullptr;

  const ReadHold &l0 = h.read_holds[older_rule];
  const ReadHold &l6 = h.read_holds[young_rule];
  uint64_t origin = l0.ar_cycle;
  auto at = [origin](uint64_t cycle) { return cycle ? (long long)(cycle - origin) : -1ll; };
  uint64_t l0_report = h.cmpl_cycles.size() > older ? h.cmpl_cycles[older] : 0;
  uint64_t l6_report = h.cmpl_cycles.size() > young ? h.cmpl_cycles[young] : 0;
  bool pending = l6.taken && events.expiry && l6.ar_cycle < events.expiry - 2 &&
                 (!l6.answered || l6.rlast_cycle >= events.expiry - 2);
  pending_rounds += pending;
  std::printf("from L0's AR: L0 ARID %u beats 0 and 1 by %lld, reported at %lld, expiry at %lld, "
              "late beats RLAST at %lld; L6 ARID %u AR at %lld, RLAST at %lld, reported at %lld; "
              "L6 pending at the expiry %d\n",
              l0.id, at(older_early), at(l0_report), at(events.expiry ? events.expiry - 2 : 0),
              at(l0.rlast_cycle), l6.id, at(l6.ar_cycle), at(l6.rlast_cycle), at(l6_report),
              int(pending));

  h.checker.expect(l0.taken == 1 && l0.answered == 1, h.cycle(),
                   what + ": L0's read not taken and answered once");
  h.checker.expect(l6.taken == 1 && l6.answered == 1, h.cycle(),
                   what + ": L6's read not taken and answered once");
  h.checker.expect(h.traps.empty(), h.cycle(),
                   what + ": " + std::to_string(h.traps.size()) + " traps, the first at program " +
                       std::to_string(h.traps.empty() ? 0 : h.traps[0].prog) + " cause " +
                       std::to_string(h.traps.empty() ? 0 : h.traps[0].cause) +
                       ", expected none");

  // Each dumped register against the model
  for (unsigned k = 0; k < std::size(dumped); k++) {
    unsigned differ = 0;
    for (unsigned b = 0; b < 64; b++)
      differ += h.phys.read8(kDump + 64 * k + b) != h.model.byte(dumped[k], b);
    h.checker.expect(differ == 0, h.cycle(),
                     what + ": v" + std::to_string(dumped[k]) + " differs from the model in " +
                         std::to_string(differ) + " of 64 bytes");
  }

  RasCounts seen = read_ras(h);
  expect_count(h, what, "RD_TIMEOUT", seen.rd_timeout, 1);
  h.checker.expect((seen.log_status & NCV_RAS_LOG_VALID) &&
                       seen.logged_class() == NCV_RAS_CLASS_RD_TIMEOUT && seen.log_loc == l0.id,
                   h.cycle(),
                   what + ": log " + hex(seen.log_status) + " loc " + std::to_string(seen.log_loc) +
                       ", expected RD_TIMEOUT on L0's ARID " + std::to_string(l0.id));
  expect_count(h, what, "LATE_RSP", seen.late, 1);
  expect_count(h, what, "UNEXP_RSP", seen.unexpected, 0);
  expect_count(h, what, "QUARANTINED", seen.quarantined, 0);

  h.apb_write(NCV_RAS_IRQ_STATUS_OFFSET, NCV_RAS_CLASS_MASK);
  h.apb_write(NCV_RAS_WDOG_LIMIT_OFFSET, NCV_RAS_WDOG_LIMIT_RESET);
  h.final_checks();
  h.read_holds.clear();
  return h.checker.failures == failures;
}

}  // namespace

// ARREADY stays low while the read of a vle64.v expires and the load traps.
// Memory idle stays low and ARVALID high until the interconnect takes the
// AR, whose late response counts LATE_RSP and ends the quarantine.
bool test_idle_ar_held(Harness &h) { return ar_held(h, false); }

// As above, with a unit-only reset in the first cycle of memory idle after
// the trap. The AR must be taken before it, so the quarantine ends.
bool test_idle_ar_held_unit_reset(Harness &h) { return ar_held(h, true); }

// vse64.v v8 to A with its W beats taken and AWREADY low. Memory idle stays
// low and AWVALID high until the AW is taken, and A holds v8.
bool test_idle_aw_held(Harness &h) { return aw_held(h, false); }

// As above, with a unit-only reset in the first cycle of memory idle and a
// vse64.v v16 to B after it. The W beats taken before the reset pair with
// the first AW the interconnect takes, so A must hold v8 and B v16.
bool test_idle_aw_held_unit_reset(Harness &h) { return aw_held(h, true); }

// L0, a masked vle64.v whose beats 2 and 3 hold only inactive elements, is
// answered with beats 0 and 1 and then paused long past the expiry of its
// ARID. Seven vlse64.v and a vle64.v take the rest of the load buffer and
// L6, a two-beat vle64.v, the rows freed after them. L0 and L6 must both
// complete without a trap and with the model's data, RD_TIMEOUT counts L0's
// read alone and its late beats count LATE_RSP.
bool test_expire_rows_reused(Harness &h) {
  map_memory(h);
  h.axi.fixed         = true;
  h.axi.fixed_latency = kFastLatency;
  h.host.dispatch_gap = 0.0;
  h.host.cmpl_ready   = 1.0;
  h.mmu.min_latency   = 1;
  h.mmu.max_latency   = 1;
  h.mmu.req_ready     = 1.0;
  unsigned pending    = 0;
  for (const RowRound &round : kRowRounds) {
    row_round(h, round, pending);
    if (h.checker.failures > 40) break;
  }
  std::printf("L6's read pending at L0's expiry in %u of %zu rounds\n", pending,
              std::size(kRowRounds));
  return !h.checker.failed();
}

}  // namespace tb

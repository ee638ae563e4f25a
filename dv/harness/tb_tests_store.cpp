// ============================================================================
// tb_tests_store.cpp
// Lost B responses, mask poison, long strides, store bandwidth
// ============================================================================

#include <algorithm>
#include <cstdio>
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

constexpr uint64_t kData       = 0x80000000ull;   // 64 KiB, 4 KiB pages
constexpr uint64_t kDataPhys   = 0x1280000000ull;
constexpr uint64_t kDataBytes  = 64 * 1024;
constexpr uint64_t kInit       = 0x81000000ull;   // register images and masks
constexpr uint64_t kDump       = 0x98000000ull;   // register dumps
constexpr uint64_t kDumpBytes  = 1ull << 20;
constexpr uint64_t kStream     = 0xa0000000ull;   // bandwidth streams, one 2 MiB page
constexpr uint64_t kWide       = 0xc0000000ull;   // 4 MiB of 4 KiB pages
constexpr uint64_t kWidePhys   = 0x3000000000ull;
constexpr uint64_t kWideBytes  = 4ull << 20;
constexpr uint64_t kHuge       = 0x100000000ull;  // one 1 GiB page
constexpr uint64_t kHugePhys   = 0x8000000000ull;

constexpr unsigned kTick       = 16;  // cycles per watchdog tick
constexpr unsigned kBreadyHold = 17;  // longest BREADY hold before a time-out is reported
constexpr unsigned kRasDelay   = 2;   // event to ras_irq_o

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

std::vector<uint8_t> random_bytes(Harness &h, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (auto &byte : bytes) byte = uint8_t(h.rng.next());
  return bytes;
}

void init_registers(Harness &h) {
  h.preload(kInit, random_bytes(h, 32 * 64));
  for (unsigned reg = 0; reg < 32; reg += 8)
    h.program.push_back({make(load_whole(64, reg, 10, 8), 64, 0, 0, false, false,
                              kInit + reg * 64)});
}

// Whole-register stores of one LMUL 8 group to the next free dump slot
struct DumpArea {
  uint64_t next = kDump;

  void group(Harness &h, unsigned reg) {
    h.checker.expect(next + 512 <= kDump + kDumpBytes, 0, "register dump area exhausted");
    h.program.push_back({make(store_whole(reg, 10, 8), 64, 0, 0, false, false, next)});
    next += 512;
  }
};

bool start(Harness &h) {
  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  return !h.checker.failed();
}

// Steps until memory idle is high and the AXI model has nothing outstanding
// but withheld B responses
bool drain(Harness &h, unsigned limit) {
  for (unsigned k = 0; k < limit; k++) {
    if (h.mem_idle() && h.idle()) return true;
    h.step();
  }
  return false;
}

bool covers(uint64_t addr, unsigned len, uint64_t block) {
  uint64_t first = addr & ~31ull;
  return block >= first && block <= first + 32ull * len;
}

struct AddressEvent {
  unsigned id    = 0;
  uint64_t addr  = 0;
  unsigned len   = 0;
  uint64_t cycle = 0;
};

// Flips two bits of the one register file word holding value
bool poison_word(Harness &h, VrfMacros &vrf, uint64_t value) {
  std::vector<std::vector<unsigned>> found;
  for (unsigned preg = 0; preg < VrfMacros::kPregs; preg++)
    for (unsigned beat = 0; beat < VrfMacros::kBeats; beat++)
      for (unsigned lane = 0; lane < VrfMacros::kLanes; lane++)
        if (vrf.read(preg, beat, lane).data == value) found.push_back({preg, beat, lane});
  h.checker.expect(found.size() == 1, h.cycle(),
                   "word " + hex(value) + " found " + std::to_string(found.size()) + " times");
  if (found.size() != 1) return false;
  auto [first, second] = uncorrectable_pair(h.rng, VrfMacros::kWordBits);
  vrf.flip(found[0][0], found[0][1], found[0][2], first);
  vrf.flip(found[0][0], found[0][1], found[0][2], second);
  std::printf("flipped bits %u and %u of preg %u beat %u lane %u\n", first, second, found[0][0],
              found[0][1], found[0][2]);
  return true;
}

// The memory mode of the bandwidth targets: 40 cycles, no backpressure,
// commit in the completion cycle
void bandwidth_setup(Harness &h) {
  h.axi.fixed              = true;
  h.host.dispatch_gap      = 0.0;
  h.host.cmpl_ready        = 1.0;
  h.host.commit_same_cycle = 1.0;
  h.host.commit_max_delay  = 1;
  h.mmu.req_ready          = 1.0;
  h.mmu.min_latency        = 1;
  h.mmu.max_latency        = 1;
  h.pages.map(kStream, kStream, 2 << 20, PAGE_2M);
}

double report(const char *what, uint64_t bytes, uint64_t window) {
  double rate = window ? double(bytes) / double(window) / 32.0 : 0.0;
  std::printf("FIGURE %s: %llu bytes in %llu cycles, %.1f%% of 32 B/cycle (no target)\n", what,
              (unsigned long long)bytes, (unsigned long long)window, 100.0 * rate);
  return rate;
}

}  // namespace

// ----------------------------------------------------------------------------
// Lost B response
// ----------------------------------------------------------------------------

namespace {

// A vse64.v whose write never gets its B response is followed by a vle64.v
// of the same block and by a store that writes the block again. The write
// must time out within two watchdog limits, be logged with its ID and
// address and leave its ID quarantined. The load must be held until the
// time-out and then complete, the second store must not use the quarantined
// ID, and memory idle must rise with the write still unanswered. A late B
// then frees the ID and counts as LATE_RSP. When chained, a store that
// overlaps the first one follows it at once, so its write must take the
// same AWID and wait behind the lost response, and both late B responses
// count as LATE_RSP.
bool lost_write(Harness &h, bool chained) {
  constexpr unsigned kLimit = 16;
  const uint64_t     limit_cycles = uint64_t(kLimit) * kTick;

  h.pages.map(kData, kDataPhys, kDataBytes, PAGE_4K);
  h.pages.map(kInit, kInit, 8192, PAGE_4K);
  h.pages.map(kDump, kDump, kDumpBytes, PAGE_4K);
  h.preload(kData, random_bytes(h, kDataBytes));
  init_registers(h);

  // Program
  uint64_t offset = 0x2000 + 128 * h.rng.below(16);
  uint64_t block  = kDataPhys + offset + 32 * h.rng.below(2);
  h.phys.lost_write_blocks.insert(block);
  size_t lost_store = h.program.size();
  h.program.push_back({make(store(64, 8, 10), 64, 0, 8, false, false, kData + offset)});
  if (chained)
    h.program.push_back({make(store(64, 9, 10), 64, 0, 4, false, false, kData + offset + 8)});
  size_t held_load = h.program.size();
  h.program.push_back({make(load(64, 16, 10), 64, 0, 8, false, false, kData + offset)});
  h.program.push_back({make(opv(0x00, IVV, 17, 16, 9), 64, 0, 8)});
  h.program.push_back({make(store(64, 24, 10), 64, 0, 4, false, false, kData + offset + 16)});
  DumpArea dump;
  for (unsigned reg = 0; reg < 32; reg += 8) dump.group(h, reg);

  // Event capture
  std::vector<AddressEvent> writes;
  std::vector<AddressEvent> reads;
  uint64_t irq_cycle    = 0;
  uint64_t commit_cycle = 0;
  h.on_write_address = [&](unsigned id, uint64_t addr, unsigned len) {
    writes.push_back({id, addr, len, h.cycle()});
  };
  h.on_read_address = [&](unsigned id, uint64_t addr, unsigned len) {
    reads.push_back({id, addr, len, h.cycle()});
  };
  h.on_sample = [&]() {
    if (!irq_cycle && h.ras_irq()) irq_cycle = h.cycle();
  };
  h.after_commit = [&](size_t prog, const ncv::Completion &) {
    if (prog == lost_store) commit_cycle = h.cycle();
  };

  // Run
  h.reset(8, true);
  for (unsigned k = 0; k < 4; k++) h.step();
  h.apb_write(NCV_RAS_WDOG_LIMIT_OFFSET, kLimit);
  h.apb_write(NCV_RAS_IRQ_ENABLE_OFFSET, NCV_RAS_CLASS_MASK);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.run_until_done();
  if (h.checker.failed()) return false;
  bool idle = drain(h, 4000);
  h.checker.expect(idle, h.cycle(), "memory idle low with only the lost write outstanding");
  const unsigned owed = chained ? 2 : 1;
  h.checker.expect(h.withheld_writes() == owed, h.cycle(),
                   std::to_string(h.withheld_writes()) + " writes without a B response, expected " +
                       std::to_string(owed));
  h.on_sample = nullptr;

  // The lost write and the first read of its block
  const AddressEvent *lost = nullptr;
  for (const AddressEvent &event : writes)
    if (covers(event.addr, event.len, block)) {
      lost = &event;
      break;
    }
  if (!lost) {
    h.checker.fail(h.cycle(), "no write to the block " + hex(block));
    return false;
  }
  const AddressEvent *held = nullptr;
  for (const AddressEvent &event : reads)
    if (covers(event.addr, event.len, block)) {
      held = &event;
      break;
    }
  std::printf("lost write id %u addr %s at cycle %llu, store committed at %llu, interrupt at %llu, "
              "held read at %llu, load completed at %llu\n",
              lost->id, hex(lost->addr).c_str(), (unsigned long long)lost->cycle,
              (unsigned long long)commit_cycle, (unsigned long long)irq_cycle,
              held ? (unsigned long long)held->cycle : 0ull,
              (unsigned long long)h.cmpl_cycles[held_load]);

  // Time-out between one and two limits after the ID became busy, which is
  // no earlier than the commit and no later than the AW handshake
  h.checker.expect(irq_cycle != 0, h.cycle(), "no interrupt for the write time-out");
  h.checker.expect(irq_cycle >= commit_cycle + limit_cycles, h.cycle(),
                   "time-out reported less than one limit after the store's commit");
  h.checker.expect(irq_cycle <= lost->cycle + 2 * limit_cycles + kBreadyHold + kRasDelay, h.cycle(),
                   "time-out reported later than two limits after the AW");

  // The load waits for the time-out, which is no earlier than one limit
  // after the commit and no earlier than the report less the BREADY hold
  h.checker.expect(held != nullptr, h.cycle(), "the load never read the block of the lost write");
  if (held) {
    h.checker.expect(held->cycle >= commit_cycle + limit_cycles, h.cycle(),
                     "load read the block before the write could time out");
    h.checker.expect(held->cycle + kBreadyHold + kRasDelay >= irq_cycle, h.cycle(),
                     "load read the block before the write expired");
  }

  // The overlapping store is sent while the lost write is outstanding, so it
  // chains on its AWID. Every other later write is committed after the
  // time-out, so none may take the quarantined ID.
  const AddressEvent *chain = nullptr;
  for (size_t k = size_t(lost - writes.data()) + 1; k < writes.size(); k++) {
    const AddressEvent &event = writes[k];
    if (chained && !chain && covers(event.addr, event.len, block)) {
      chain = &event;
      h.checker.expect(event.id == lost->id, h.cycle(),
                       "overlapping write on AWID " + std::to_string(event.id) + ", expected " +
                           std::to_string(lost->id));
      continue;
    }
    h.checker.expect(event.id != lost->id, h.cycle(),
                     "write to " + hex(event.addr) + " on the quarantined AWID " +
                         std::to_string(event.id));
  }
  h.checker.expect(!chained || chain, h.cycle(), "no write of the overlapping store");

  // Log, counters and quarantine
  uint32_t status      = h.apb_read(NCV_RAS_IRQ_STATUS_OFFSET);
  uint32_t timeouts    = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_WR_TIMEOUT));
  uint32_t log_status  = h.apb_read(NCV_RAS_LOG_STATUS_OFFSET);
  uint32_t log_loc     = h.apb_read(NCV_RAS_LOG_LOC_OFFSET);
  uint64_t log_addr    = h.apb_read(NCV_RAS_LOG_ADDR_LO_OFFSET) |
                         uint64_t(h.apb_read(NCV_RAS_LOG_ADDR_HI_OFFSET)) << 32;
  uint32_t quarantined = h.apb_read(NCV_RAS_QUARANTINED_OFFSET);
  std::printf("irq status %03x, WR_TIMEOUT %u, log status %08x loc %u addr %s, quarantined %u\n",
              status, timeouts, log_status, log_loc, hex(log_addr).c_str(), quarantined);
  h.checker.expect(status == (1u << NCV_RAS_CLASS_WR_TIMEOUT), h.cycle(),
                   "RAS status " + hex(status) + ", expected WR_TIMEOUT alone");
  h.checker.expect(timeouts == 1, h.cycle(),
                   "WR_TIMEOUT count " + std::to_string(timeouts) + ", expected 1");
  h.checker.expect((log_status & NCV_RAS_LOG_VALID) && !(log_status & NCV_RAS_LOG_OVERFLOW) &&
                       ((log_status & NCV_RAS_LOG_CLASS_MASK) >> NCV_RAS_LOG_CLASS_SHIFT) ==
                           NCV_RAS_CLASS_WR_TIMEOUT,
                   h.cycle(), "log status " + hex(log_status));
  h.checker.expect(log_loc == lost->id, h.cycle(), "log location " + std::to_string(log_loc) +
                                                       ", expected AWID " + std::to_string(lost->id));
  h.checker.expect(log_addr == lost->addr, h.cycle(),
                   "log address " + hex(log_addr) + ", expected " + hex(lost->addr));
  h.checker.expect(quarantined == 1, h.cycle(), std::to_string(quarantined) + " IDs quarantined");
  if (h.checker.failed()) return false;

  // The late B response frees the ID and counts as late
  h.release_lost_writes();
  for (unsigned k = 0; k < 200 && !h.idle(); k++) h.step();
  for (unsigned k = 0; k < 8; k++) h.step();
  uint32_t late       = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_LATE_RSP));
  uint32_t unexpected = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_UNEXP_RSP));
  quarantined         = h.apb_read(NCV_RAS_QUARANTINED_OFFSET);
  timeouts            = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_WR_TIMEOUT));
  std::printf("after the late B: LATE_RSP %u, UNEXP_RSP %u, WR_TIMEOUT %u, quarantined %u\n", late,
              unexpected, timeouts, quarantined);
  h.checker.expect(h.idle(), h.cycle(), "late B response not taken");
  h.checker.expect(late == owed, h.cycle(), "LATE_RSP count " + std::to_string(late));
  h.checker.expect(unexpected == 0, h.cycle(), "UNEXP_RSP count " + std::to_string(unexpected));
  h.checker.expect(quarantined == 0, h.cycle(), "ID still quarantined after its late B response");

  // More stores than write IDs after the release
  for (unsigned k = 0; k < 24; k++)
    h.program.push_back({make(store(64, 8 * (k % 4), 10), 64, 0, 8, false, false,
                              kData + 0x8000 + 256 * k)});
  h.run_until_done();
  h.apb_write(NCV_RAS_IRQ_STATUS_OFFSET, NCV_RAS_CLASS_MASK);
  h.apb_write(NCV_RAS_LOG_STATUS_OFFSET, NCV_RAS_LOG_VALID);
  h.step();
  if (!h.checker.failed()) h.final_checks();
  return !h.checker.failed();
}

}  // namespace

bool test_lost_write(Harness &h) { return lost_write(h, false); }
bool test_lost_write_chained(Harness &h) { return lost_write(h, true); }

// ----------------------------------------------------------------------------
// Poisoned mask word
// ----------------------------------------------------------------------------

// One 64-bit word w of v0 is poisoned. Every masked access at EEW 8 whose
// elements from vstart to vl - 1 reach elements 64w to 64w + 63 must fault
// with cause 19 at the lowest of them, whatever its mask bit held, and write
// nothing from there on. Accesses that end below the word or start above it
// complete normally.
bool test_poison_mask(Harness &h) {
  VrfMacros   vrf;
  std::string error = vrf.open();
  if (!error.empty()) {
    h.checker.fail(0, error);
    return false;
  }
  h.pages.map(kData, kDataPhys, kDataBytes, PAGE_4K);
  h.pages.map(kInit, kInit, 8192, PAGE_4K);
  h.pages.map(kDump, kDump, kDumpBytes, PAGE_4K);
  h.preload(kData, random_bytes(h, kDataBytes));
  if (!start(h)) return false;
  h.apb_write(NCV_RAS_IRQ_ENABLE_OFFSET, NCV_RAS_CLASS_MASK);

  // v0 from eight distinct words, and the word to poison with its first
  // mask bit drawn
  init_registers(h);
  unsigned              word = unsigned(h.rng.range(1, 6));
  std::vector<uint64_t> masks;
  while (masks.size() < 8) {
    uint64_t value = h.rng.next();
    if (std::find(masks.begin(), masks.end(), value) == masks.end()) masks.push_back(value);
  }
  masks[word] = h.rng.chance(0.5) ? masks[word] | 1 : masks[word] & ~1ull;
  std::vector<uint8_t> image(64);
  for (unsigned k = 0; k < 64; k++) image[k] = uint8_t(masks[k / 8] >> (8 * (k % 8)));
  h.preload(kInit + 0x1000, image);
  h.program.push_back({make(load(64, 0, 10), 64, 0, 8, false, false, kInit + 0x1000)});
  h.run_until_done();
  for (unsigned k = 0; k < 8; k++) h.step();
  if (h.checker.failed()) return false;
  if (!poison_word(h, vrf, masks[word])) return false;
  unsigned first   = 64 * word;
  unsigned inside  = first + unsigned(h.rng.range(1, 63));
  unsigned above   = first + 64;
  std::printf("poisoned v0 word %u (%s), the word below holds %s\n", word, hex(masks[word]).c_str(),
              hex(masks[word - 1]).c_str());

  // The model cannot see the poison, so its copies of the mask bits where
  // the faults must fall are set, which makes those elements active
  for (unsigned element : {first, inside})
    h.model.set_byte(0, element / 8, uint8_t(h.model.byte(0, element / 8) | (1u << (element % 8))));

  // Cases
  DumpArea dump;
  auto push = [&](uint32_t insn, unsigned sew, uint64_t vl, uint64_t vstart, uint64_t base,
                  int64_t fault, uint64_t stride = 0) {
    if (fault >= 0) h.hw_error_at[h.program.size()] = uint64_t(fault);
    ncv::Request request = make(insn, sew, 3, vl, h.rng.chance(0.5), h.rng.chance(0.5), base,
                                stride);
    request.vstart = vstart;
    h.program.push_back({request});
  };
  push(load(8, 8, 10, UNIT, 0, false), 8, 512, 0, kData + 0x100, first);
  dump.group(h, 8);
  push(store(8, 16, 10, UNIT, 0, false), 8, 512, 0, kData + 0x1000, first);
  push(load(8, 24, 10, UNIT, 0, false), 8, first, 0, kData + 0x2000, -1);
  dump.group(h, 24);
  push(store(8, 16, 10, UNIT, 0, false), 8, 512, inside, kData + 0x3000, inside);
  push(store(8, 24, 10, STRIDED, 11, false), 8, 512, 0, kData + 0x4000, first, 3);
  push(store(8, 8, 10, UNIT, 0, false), 8, 512, above, kData + 0x5000, -1);
  push(load(16, 8, 10, UNIT, 0, false), 16, 256, 0, kData + 0x6000, first < 256 ? int64_t(first) : -1);
  dump.group(h, 8);
  push(load(8, 24, 10, STRIDED, 11, false), 8, 512, 0, kData + 0x7003, first, 5);
  dump.group(h, 24);
  dump.group(h, 16);
  h.run_until_done();
  h.expect_forms_executed({"unit-stride load", "unit-stride store", "strided load",
                           "strided store"});
  if (h.checker.failed()) return false;

  for (unsigned k = 0; k < 4; k++) h.step();
  uint32_t ue = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_VRF_UE));
  std::printf("VRF_UE count %u, traps %zu\n", ue, h.traps.size());
  h.checker.expect(ue >= 1, h.cycle(), "poisoned mask word not counted as VRF_UE");
  h.apb_write(NCV_RAS_IRQ_STATUS_OFFSET, NCV_RAS_CLASS_MASK);
  h.apb_write(NCV_RAS_LOG_STATUS_OFFSET, NCV_RAS_LOG_VALID);
  h.step();
  h.final_checks();
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Long strided stores
// ----------------------------------------------------------------------------

// vsse8.v at vl 512 with strides of 32 bytes to past 1 MiB, each followed by
// a vlse8.v of the same elements and a vle8.v at its base. Bursts never cross
// 128 bytes, so at a stride of 128 or more every element takes its own
// write. Two stores back to back need 1,024 such writes.
bool test_strided_store_long(Harness &h) {
  h.pages.map(kInit, kInit, 8192, PAGE_4K);
  h.pages.map(kDump, kDump, kDumpBytes, PAGE_4K);
  h.pages.map(kWide, kWidePhys, kWideBytes, PAGE_4K);
  h.pages.map(kHuge, kHugePhys, 1ull << 30, PAGE_1G);
  init_registers(h);

  struct Case {
    uint64_t base;
    int64_t  stride;
    bool     paired;  // a second store follows at once
  };
  const std::vector<Case> cases = {
      {kHuge + 0x1000, 32, false},
      {kHuge + 0x40000 + 3, -48, false},
      {kHuge + 0x80000 + 5, 129, false},
      {kWide + 0x10, 4096 + 8, false},
      {kWide + kWideBytes - 0x1000 + 9, -(4096 + 24), false},
      {kHuge + 0x1000000 + 1, (1 << 20) + 64, false},
      {kHuge + 0x200000, 160, true},
      {kHuge + 0x300000 + 31, -200, false},
  };

  uint64_t writes = 0;
  h.on_write_address = [&](unsigned, uint64_t addr, unsigned) {
    if (addr < kDump || addr >= kDump + kDumpBytes) writes++;
  };
  if (!start(h)) return false;

  DumpArea dump;
  for (size_t k = 0; k < cases.size(); k++) {
    const Case &one = cases[k];
    h.program.push_back({make(opv(0x00, IVI, 8, 8, 1), 8, 3, 512)});
    h.program.push_back({make(store(8, 8, 10, STRIDED, 11), 8, 3, 512, false, false, one.base,
                              uint64_t(one.stride))});
    unsigned stores = 1;
    if (one.paired) {
      const Case &next = cases[k + 1];
      h.program.push_back({make(store(8, 8, 10, STRIDED, 11), 8, 3, 512, false, false, next.base,
                                uint64_t(next.stride))});
      stores = 2;
    }
    for (unsigned s = 0; s < stores; s++) {
      const Case &load_case = cases[k + s];
      h.program.push_back({make(load(8, 16, 10, STRIDED, 11), 8, 3, 512, false, false,
                                load_case.base, uint64_t(load_case.stride))});
      dump.group(h, 16);
      h.program.push_back({make(load(8, 24, 10), 8, 3, 512, false, false, load_case.base)});
      dump.group(h, 24);
    }
    uint64_t before = writes;
    uint64_t begin  = h.cycle();
    h.run_until_done();
    if (h.checker.failed()) return false;
    h.checker.expect(drain(h, 20000), h.cycle(), "memory never idle after the strided stores");
    uint64_t seen   = writes - before;
    bool     spread = true;
    for (unsigned s = 0; s < stores; s++) {
      int64_t stride = cases[k + s].stride;
      spread         = spread && (stride >= 128 || stride <= -128);
    }
    std::printf("stride %lld%s: %llu writes, %llu cycles\n", (long long)one.stride,
                one.paired ? " and the next store" : "", (unsigned long long)seen,
                (unsigned long long)(h.cycle() - begin));
    if (spread)
      h.checker.expect(seen == 512ull * stores, h.cycle(),
                       std::to_string(seen) + " writes for " + std::to_string(stores) +
                           " stores of 512 elements 128 bytes or more apart");
    k += stores - 1;
  }
  h.final_checks();
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Store bandwidth
// ----------------------------------------------------------------------------

// 32 pairs of vle64.v and vse64.v at LMUL 8 copy 16 KiB, from the first
// dispatch to the last W beat
bool test_bw_copy(Harness &h) {
  bandwidth_setup(h);
  h.preload(kStream, random_bytes(h, 16384));
  if (!start(h)) return false;
  for (unsigned k = 0; k < 32; k++) {
    h.program.push_back({make(load(64, 8 * (k % 4), 10), 64, 3, 64, false, false,
                              kStream + 512 * k)});
    h.program.push_back({make(store(64, 8 * (k % 4), 10), 64, 3, 64, false, false,
                              kStream + 0x10000 + 512 * k)});
  }
  h.run_until_done();
  if (h.checker.failed()) return false;
  h.final_checks();
  uint64_t window = h.last_w_cycle >= h.dispatch_cycles[0] ? h.last_w_cycle - h.dispatch_cycles[0] + 1
                                                           : 0;
  h.checker.expect(report("copy vle64/vse64 LMUL 8 over 16 KiB", 16384, window) > 0, h.cycle(),
                   "no copy window measured");
  return !h.checker.failed();
}

// Two store streams over 16 KiB in which every store shares a 32-byte block
// with the next: vse64.v at LMUL 8 offset by 16 bytes, and vse64.v of six
// elements (48 bytes). Registers are loaded outside the windows.
bool test_bw_vse64_shared(Harness &h) {
  bandwidth_setup(h);
  h.preload(kStream + 0x40000, random_bytes(h, 2048));
  if (!start(h)) return false;
  for (unsigned k = 0; k < 4; k++)
    h.program.push_back({make(load(64, 8 * k, 10), 64, 3, 64, false, false,
                              kStream + 0x40000 + 512 * k)});
  h.run_until_done();
  if (h.checker.failed() || !drain(h, 2000)) return false;

  size_t first = h.program.size();
  for (unsigned k = 0; k < 32; k++)
    h.program.push_back({make(store(64, 8 * (k % 4), 10), 64, 3, 64, false, false,
                              kStream + 16 + 512 * k)});
  h.run_until_done();
  h.checker.expect(drain(h, 2000), h.cycle(), "memory never idle after the LMUL 8 stream");
  if (h.checker.failed()) return false;
  uint64_t window = h.last_w_cycle - h.dispatch_cycles[first] + 1;
  double   wide   = report("vse64 LMUL 8 over 16 KiB offset by 16 bytes", 16384, window);

  // The same short stores 64 bytes apart, so that no block is shared
  constexpr unsigned kSmall = 341;
  double             narrow[2] = {0.0, 0.0};
  for (unsigned spacing : {48u, 64u}) {
    first = h.program.size();
    for (unsigned k = 0; k < kSmall; k++)
      h.program.push_back({make(store(64, k % 32, 10), 64, 0, 6, false, false,
                                kStream + (spacing == 48 ? 0x20000 : 0x30000) + spacing * k)});
    h.run_until_done();
    h.checker.expect(drain(h, 2000), h.cycle(), "memory never idle after the short stores");
    if (h.checker.failed()) return false;
    window = h.last_w_cycle - h.dispatch_cycles[first] + 1;
    narrow[spacing == 64] = report(spacing == 48 ? "vse64 of 48 bytes, 341 stores 48 bytes apart"
                                                 : "vse64 of 48 bytes, 341 stores 64 bytes apart",
                                   48 * kSmall, window);
  }
  h.final_checks();
  h.checker.expect(wide > 0 && narrow[0] > 0 && narrow[1] > 0, h.cycle(), "no store window measured");
  return !h.checker.failed();
}

}  // namespace tb

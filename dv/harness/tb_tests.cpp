// ============================================================================
// tb_tests.cpp
// Directed, random and target tests of ncv_top
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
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
// Address map of the tests
// ----------------------------------------------------------------------------

constexpr uint64_t kData        = 0x80000000ull;       // 64 KiB of operands
constexpr uint64_t kDataPhys    = 0x1280000000ull;
constexpr uint64_t kDataBytes   = 64 * 1024;
constexpr uint64_t kInit        = 0x81000000ull;       // register images
constexpr uint64_t kScratch     = 0x90000000ull;       // final register dump
constexpr uint64_t kStream      = 0xa0000000ull;       // bandwidth streams, one 2 MiB page
constexpr uint64_t kHuge        = 0x100000000ull;      // 32 KiB used of one 1 GiB page
constexpr uint64_t kHugePhys    = 0x8000000000ull;

void standard_map(Harness &h) {
  h.pages.map(kData, kDataPhys, kDataBytes, PAGE_4K);
  h.pages.map(kInit, kInit, 8192, PAGE_4K);
  h.pages.map(kScratch, kScratch, 8192, PAGE_4K);
  h.pages.map(kHuge, kHugePhys, 1ull << 30, PAGE_1G);
}

// Fills every register from random memory with whole-register loads
void init_registers(Harness &h) {
  std::vector<uint8_t> image(32 * 64);
  for (auto &byte : image) byte = uint8_t(h.rng.next());
  h.preload(kInit, image);
  for (unsigned reg = 0; reg < 32; reg += 8)
    h.program.push_back({make(load_whole(64, reg, 10, 8), 64, 0, 0, false, false,
                              kInit + reg * 64)});
}

void fill_data(Harness &h) {
  std::vector<uint8_t> data(kDataBytes);
  for (auto &byte : data) byte = uint8_t(h.rng.next());
  h.preload(kData, data);
  for (auto &byte : data) byte = uint8_t(h.rng.next());
  h.preload(kHuge, std::vector<uint8_t>(data.begin(), data.begin() + kDataBytes / 2));
}

// Stores every register, so the final state is compared through memory
void dump_registers(Harness &h) {
  for (unsigned reg = 0; reg < 32; reg += 8)
    h.program.push_back({make(store_whole(reg, 10, 8), 64, 0, 0, false, false,
                              kScratch + reg * 64)});
}

// Fills every register without the memory path: vmv.v.x, then eight
// in-place vslide1down.vx shifts in one random element each
void init_registers_alu(Harness &h) {
  for (unsigned reg = 0; reg < 32; reg++) {
    h.program.push_back({make(opv(0x17, IVX, reg, 0, 10), 64, 0, 8, false, false, h.rng.next())});
    for (unsigned element = 0; element < 8; element++)
      h.program.push_back({make(opv(0x0f, MVX, reg, reg, 10), 64, 0, 8, false, false, h.rng.next())});
  }
}

// Reads every register through scalar moves: vmv.x.s returns element 0 and
// an in-place vslidedown by one brings up the next element
void dump_registers_scalar(Harness &h) {
  for (unsigned reg = 0; reg < 32; reg++)
    for (unsigned element = 0; element < 8; element++) {
      h.program.push_back({make(opv(0x10, MVV, 10, reg, 0x00), 64, 0, 8)});  // vmv.x.s
      h.program.push_back({make(opv(0x0f, IVI, reg, reg, 1), 64, 0, 8)});    // vslidedown.vi
    }
}

// ----------------------------------------------------------------------------
// Random instruction generators
// ----------------------------------------------------------------------------

struct Shape {
  unsigned sew;
  int      lmul;
};

Shape random_shape(Rng &rng, bool fp) {
  for (;;) {
    unsigned sew  = fp ? (rng.chance(0.5) ? 32u : 64u) : (8u << rng.below(4));
    int      lmul = int(rng.range(0, 6)) - 3;
    if (lmul < 0 && sew > (64u >> -lmul)) continue;
    return {sew, lmul};
  }
}

uint64_t random_vl(Rng &rng, const ncv::Vtype &vtype) {
  unsigned vlmax = ncv::vlmax(vtype);
  if (rng.chance(0.05)) return 0;
  if (rng.chance(0.5)) return vlmax;
  return rng.range(1, vlmax);
}

uint64_t random_scalar(Rng &rng) {
  switch (rng.below(4)) {
    case 0: return rng.below(16);
    case 1: return uint64_t(-int64_t(rng.below(16)));
    case 2: return rng.next();
    default: return 1ull << rng.below(64);
  }
}

// Operations of the permute queue: slides, gathers, compress, scalar moves,
// mask operations and reductions
bool is_permute(const ncv::Decoded &d) {
  unsigned f6  = d.funct6;
  bool     opm = d.funct3 == MVV || d.funct3 == MVX;
  if (opm) return f6 <= 0x07 || f6 == 0x0e || f6 == 0x0f || f6 == 0x10 || f6 == 0x14 ||
                  f6 == 0x17 || (f6 >= 0x18 && f6 <= 0x1f);
  return f6 == 0x0c || f6 == 0x0e || f6 == 0x0f || f6 == 0x30 || f6 == 0x31;
}

enum class IntMix { All, Alu, Permute };

// Integer, fixed-point, mask and permutation operations the model executes
ncv::Request random_int(Rng &rng, double illegal_rate, IntMix mix = IntMix::All) {
  static const unsigned kFunct3[] = {IVV, IVX, IVI, MVV, MVX};
  for (unsigned attempt = 0;; attempt++) {
    Shape    shape = random_shape(rng, false);
    unsigned f3    = kFunct3[rng.below(5)];
    unsigned f6    = unsigned(rng.below(64));
    unsigned vd    = unsigned(rng.below(32));
    unsigned vs2   = unsigned(rng.below(32));
    unsigned vs1   = unsigned(rng.below(32));
    bool     vm    = rng.chance(0.6);
    ncv::Request r = make(opv(f6, f3, vd, vs2, vs1, vm), shape.sew, shape.lmul, 0,
                          rng.chance(0.5), rng.chance(0.5), random_scalar(rng));
    r.vl   = random_vl(rng, r.vtype);
    r.vxrm = unsigned(rng.below(4));
    if (rng.chance(0.05) && r.vl > 1) r.vstart = rng.below(r.vl);
    ncv::Decoded d = ncv::decode(r.insn, r.vtype, r.frm);
    if (!d.modeled && d.legal) continue;
    if (!d.legal && !rng.chance(illegal_rate)) continue;
    if (d.legal && mix == IntMix::Alu && is_permute(d)) continue;
    if (d.legal && mix == IntMix::Permute && !is_permute(d)) continue;
    if (d.legal && d.requires_vstart0) r.vstart = 0;
    return r;
  }
}

ncv::Request random_fp(Rng &rng) {
  static const unsigned kOps[] = {0x00, 0x02, 0x03, 0x04, 0x05, 0x06, 0x07, 0x08, 0x09, 0x0a,
                                  0x0e, 0x0f, 0x10, 0x12, 0x12, 0x12, 0x13, 0x17, 0x18, 0x19,
                                  0x1b, 0x1c, 0x1d, 0x1f, 0x20, 0x21, 0x24, 0x27, 0x28, 0x29,
                                  0x2a, 0x2b, 0x2c, 0x2d, 0x2e, 0x2f, 0x30, 0x32, 0x33, 0x34,
                                  0x36, 0x38, 0x3c, 0x3d, 0x3e, 0x3f};
  for (;;) {
    Shape    shape = random_shape(rng, true);
    unsigned f6    = kOps[rng.below(sizeof(kOps) / sizeof(kOps[0]))];
    unsigned f3    = rng.chance(0.5) ? FVV : FVF;
    ncv::Request r = make(opv(f6, f3, unsigned(rng.below(32)), unsigned(rng.below(32)),
                              unsigned(rng.below(32)), rng.chance(0.7)),
                          shape.sew, shape.lmul, 0, rng.chance(0.5), rng.chance(0.5));
    r.vl  = random_vl(rng, r.vtype);
    r.frm = unsigned(rng.below(5));
    r.rs1 = rng.chance(0.8) ? (shape.sew == 32 ? (0xffffffff00000000ull | rng.below(1ull << 32))
                                               : rng.next())
                            : rng.next();
    ncv::Decoded d = ncv::decode(r.insn, r.vtype, r.frm);
    if (d.legal && d.modeled) return r;
  }
}

// Loads and stores over the data region. Index registers are masked first
// so every index stays inside the region. A pick of 0 to 39 fixes the form
// (pick % 10), a segment (pick / 10 odd) and a store (pick >= 20). An
// ordered of 0 or 1 fixes the order of an indexed form.
void random_memory(Harness &h, std::vector<ProgramEntry> &out, bool allow_store, int pick = -1,
                   int ordered = -1) {
  Rng &rng = h.rng;
  for (;;) {
    Shape    shape = random_shape(rng, false);
    unsigned eew   = 8u << rng.below(4);
    bool     is_store = pick >= 0 ? pick >= 20 : allow_store && rng.chance(0.4);
    unsigned form  = pick >= 0 ? unsigned(pick % 10) : unsigned(rng.below(10));
    unsigned reg   = unsigned(rng.below(32));
    bool     segment = pick >= 0 ? (pick / 10) % 2 == 1 : rng.chance(0.2);
    unsigned nf    = segment ? unsigned(rng.range(2, 8)) : 1;
    bool     vm    = rng.chance(0.7);
    uint64_t base  = (rng.chance(0.25) ? kHuge : kData) + rng.below(kDataBytes / 2);
    if (rng.chance(0.7)) base &= ~uint64_t(eew / 8 - 1);
    uint32_t insn  = 0;
    uint64_t rs2   = 0;
    Mop      mop   = UNIT;
    unsigned index_reg = unsigned(rng.below(32));
    switch (form) {
      case 0:
      case 1:
      case 2: break;
      case 3:
        mop = STRIDED;
        rs2 = uint64_t(int64_t(rng.range(0, 16)) - 8) * (eew / 8) * rng.range(1, 4);
        break;
      case 4:
      case 5:
        mop = (ordered >= 0 ? ordered == 1 : rng.chance(0.5)) ? INDEX_ORD : INDEX_UNORD;
        break;
      case 6:
        nf   = 1u << rng.below(4);
        insn = is_store ? store_whole(reg, 10, nf) : load_whole(eew, reg, 10, nf);
        break;
      case 7:
        nf   = 1;
        insn = is_store ? store(8, reg, 10, UNIT, kLumopMask) : load(8, reg, 10, UNIT, kLumopMask);
        break;
      default:
        if (!is_store) insn = load(eew, reg, 10, UNIT, kLumopFirst, vm, nf);
        break;
    }
    bool indexed = mop == INDEX_ORD || mop == INDEX_UNORD;
    if (!insn) {
      unsigned field = indexed ? index_reg : rs2 ? 11 : 0;
      insn = is_store ? store(eew, reg, 10, mop, mop == STRIDED ? 11 : field, vm, nf)
                   : load(eew, reg, 10, mop, mop == STRIDED ? 11 : field, vm, nf);
    }
    ncv::Request r = make(insn, shape.sew, shape.lmul, 0, rng.chance(0.5), rng.chance(0.5), base, rs2);
    r.vl = random_vl(rng, r.vtype);
    if (rng.chance(0.05) && r.vl > 1) r.vstart = rng.below(r.vl);
    ncv::Decoded d = ncv::decode(r.insn, r.vtype);
    if (!d.legal) continue;
    if (indexed) {
      // vand.vx idx, idx, mask at the index width keeps offsets below 16 KiB
      unsigned index_eew = d.src2.eew;
      int      lmul      = d.src2.emul;
      uint64_t mask      = index_eew == 8 ? 0xff : 0x3ff8;
      ncv::Request masking = make(opv(0x09, IVX, d.src2.reg, d.src2.reg, 12), index_eew, lmul,
                                  0, false, false, mask);
      masking.vl = ncv::vlmax(masking.vtype);
      out.push_back({masking});
    }
    out.push_back({r});
    return;
  }
}

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------

bool test_reset_apb(Harness &h) {
  h.reset(3 + unsigned(h.rng.below(10)), true);

  // An access in the first cycle after reset, or later with +apb_delay=N
  for (unsigned k = 0; k < h.apb_delay; k++) h.step();
  bool     slverr = true;
  uint32_t value  = h.apb_read(NCV_RAS_ID_OFFSET, &slverr);
  h.checker.expect(!slverr && value == NCV_RAS_ID_VALUE, h.cycle(),
                   "identification register reads " + std::to_string(value) +
                       " in the first access after reset");

  // Reset values, a write and read back, an unmapped address
  value = h.apb_read(NCV_RAS_WDOG_LIMIT_OFFSET, &slverr);
  h.checker.expect(!slverr && value == NCV_RAS_WDOG_LIMIT_RESET, h.cycle(), "watchdog limit reset value");
  value = h.apb_read(NCV_RAS_IRQ_STATUS_OFFSET, &slverr);
  h.checker.expect(!slverr && value == 0, h.cycle(), "interrupt status not clear after reset");
  for (unsigned cls = 0; cls < NCV_RAS_NUM_CLASSES; cls++) {
    value = h.apb_read(NCV_RAS_COUNT_OFFSET(cls), &slverr);
    h.checker.expect(!slverr && value == 0, h.cycle(), "counter not zero after reset");
  }
  h.apb_write(NCV_RAS_IRQ_ENABLE_OFFSET, NCV_RAS_CLASS_MASK, &slverr);
  h.checker.expect(!slverr, h.cycle(), "interrupt enable write has PSLVERR");
  value = h.apb_read(NCV_RAS_IRQ_ENABLE_OFFSET, &slverr);
  h.checker.expect(value == NCV_RAS_CLASS_MASK, h.cycle(), "interrupt enable reads back");
  h.apb_read(0xffc, &slverr);
  h.checker.expect(slverr, h.cycle(), "unmapped APB address without PSLVERR");
  h.apb_write(0xffc, 0, &slverr);
  h.checker.expect(slverr, h.cycle(), "unmapped APB write without PSLVERR");

  h.checker.expect(h.wait_ready(100), h.cycle(), "dispatch ready within 100 cycles of reset");
  h.step();
  return !h.checker.failed();
}

// A lost read response: the watchdog faults the element precisely, counts
// the time-out and quarantines the ID until the late response frees it
bool test_watchdog(Harness &h) {
  standard_map(h);
  fill_data(h);
  init_registers(h);
  h.axi.lost_release = 3000;
  uint64_t lost      = kDataPhys + 0x1000 + 32 * h.rng.below(16);
  h.phys.lost_blocks.insert(lost);
  h.program.push_back({make(load(64, 8, 10), 64, 3, 64, true, true, kData + 0x1000)});
  h.program.push_back({make(opv(0x00, IVV, 16, 8, 24), 64, 3, 64)});
  dump_registers(h);

  h.reset(8, true);
  bool slverr = false;
  for (unsigned k = 0; k < 4; k++) h.step();
  // An ID may expire one limit after its AR. The other reads take up to 60
  // cycles and then share the R channel with up to 47 bursts of four beats,
  // so the limit is 512 cycles, twice their worst case and well before the
  // late release.
  h.apb_write(NCV_RAS_WDOG_LIMIT_OFFSET, 32, &slverr);
  h.apb_write(NCV_RAS_IRQ_ENABLE_OFFSET, 1u << NCV_RAS_CLASS_RD_TIMEOUT, &slverr);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.run_until_done();
  if (h.checker.failed()) return false;

  uint32_t timeouts    = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_RD_TIMEOUT), &slverr);
  uint32_t quarantined = h.apb_read(NCV_RAS_QUARANTINED_OFFSET, &slverr);
  std::printf("read time-outs %u, quarantined IDs %u, interrupt %d\n", timeouts, quarantined,
              int(h.ras_irq()));
  h.checker.expect(timeouts >= 1, h.cycle(), "no read time-out counted");
  h.checker.expect(h.ras_irq(), h.cycle(), "no interrupt for an enabled read time-out");

  // The late response frees the quarantined ID and is counted as late
  // The count is read a few cycles after the last beat, because the read
  // engine may take some cycles to report the beat
  for (unsigned k = 0; k < 4000 && h.reads_outstanding(); k++) h.step();
  for (unsigned k = 0; k < 8; k++) h.step();
  uint32_t late = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_LATE_RSP), &slverr);
  quarantined   = h.apb_read(NCV_RAS_QUARANTINED_OFFSET, &slverr);
  h.checker.expect(late >= 1, h.cycle(), "late response not counted");
  h.checker.expect(quarantined == 0, h.cycle(), "ID still quarantined after its late response");
  h.apb_write(NCV_RAS_IRQ_STATUS_OFFSET, NCV_RAS_CLASS_MASK, &slverr);
  h.step();
  h.checker.expect(!h.ras_irq(), h.cycle(), "interrupt still high after status cleared");
  h.final_checks();
  return !h.checker.failed();
}

bool test_illegal(Harness &h) {
  standard_map(h);
  init_registers_alu(h);
  h.program.push_back({make(0x0c0572d7u, 64, 0, 8)});                   // vsetvli
  h.program.push_back({make(opv(0x00, FVV, 3, 2, 1), 16, 0, 8)});     // FP at SEW 16
  h.program.push_back({make(opv(0x00, IVV, 3, 2, 1), 64, 1, 8)});     // misaligned m2
  h.program.push_back({make(opv(0x00, IVV, 4, 2, 1), 64, 0, 8)});     // legal vadd
  h.program.push_back({make(opv(0x01, IVV, 3, 2, 1), 64, 0, 8)});     // reserved funct6
  ncv::Request vill = make(opv(0x00, IVV, 5, 2, 1), 64, 0, 0);
  vill.vtype.raw    = 1ull << 63;
  h.program.push_back({vill});
  ncv::Request reduction = make(opv(0x00, MVV, 6, 8, 1), 32, 0, 8);
  reduction.vstart       = 2;
  h.program.push_back({reduction});
  ncv::Request frm = make(opv(0x00, FVV, 7, 2, 1), 64, 0, 8);
  frm.frm          = 6;
  h.program.push_back({frm});
  ncv::Request move = make(opv(0x10, FVV, 10, 2, 0), 64, 0, 8);  // vfmv.f.s
  move.frm          = 7;
  h.program.push_back({move});
  ncv::Request compare = make(opv(0x18, FVV, 11, 2, 1), 64, 0, 0);  // vmfeq at vl 0
  compare.frm          = 5;
  h.program.push_back({compare});
  h.program.push_back({make(opv(0x30, MVV, 2, 2, 1), 32, 0, 8)});     // widening overlap
  h.program.push_back({make(load(64, 8, 10), 8, 1, 8)});               // EMUL 16
  h.program.push_back({make(opv(0x00, IVV, 9, 2, 1), 64, 0, 8)});     // legal vadd
  dump_registers_scalar(h);
  return finish(h);
}

bool test_vadd_single(Harness &h) {
  standard_map(h);
  init_registers_alu(h);
  h.program.push_back({make(opv(0x00, IVV, 3, 2, 1), 64, 0, 8)});
  dump_registers_scalar(h);
  return finish(h);
}

bool test_vle64_single(Harness &h) {
  standard_map(h);
  fill_data(h);
  init_registers(h);
  h.program.push_back({make(load(64, 1, 10), 64, 0, 8, false, false, kData)});
  dump_registers(h);
  return finish(h);
}

bool test_copy_m8(Harness &h) {
  standard_map(h);
  fill_data(h);
  for (unsigned k = 0; k < 4; k++) {
    h.program.push_back({make(load(64, 8 * k, 10), 64, 3, 64, false, false, kData + 512 * k)});
    h.program.push_back({make(store(64, 8 * k, 11), 64, 3, 64, false, false,
                              kData + 0x4000 + 512 * k)});
  }
  dump_registers(h);
  return finish(h);
}

bool test_random_int(Harness &h) {
  standard_map(h);
  init_registers_alu(h);
  unsigned count = 300;
  for (unsigned k = 0; k < count; k++) h.program.push_back({random_int(h.rng, 0.05)});
  dump_registers_scalar(h);
  return finish(h);
}

bool test_random_alu(Harness &h) {
  standard_map(h);
  init_registers_alu(h);
  for (unsigned k = 0; k < 300; k++) h.program.push_back({random_int(h.rng, 0.05, IntMix::Alu)});
  dump_registers_scalar(h);
  return finish(h);
}

bool test_random_perm(Harness &h) {
  standard_map(h);
  init_registers_alu(h);
  for (unsigned k = 0; k < 200; k++) h.program.push_back({random_int(h.rng, 0.05, IntMix::Permute)});
  dump_registers_scalar(h);
  return finish(h);
}

bool test_random_fp(Harness &h) {
  standard_map(h);
  init_registers_alu(h);
  for (unsigned k = 0; k < 300; k++) h.program.push_back({random_fp(h.rng)});
  dump_registers_scalar(h);
  return finish(h);
}

// Runs the program and fails unless every committed access executed and
// each of the forms named did
bool finish_forms(Harness &h, const std::vector<std::string> &forms) {
  bool passed = finish(h);
  h.expect_forms_executed(forms);
  return passed && !h.checker.failed();
}

bool test_random_mem(Harness &h) {
  standard_map(h);
  fill_data(h);
  init_registers(h);
  h.mmu.flush_rate = 0.002;
  for (unsigned k = 0; k < 2; k++)
    h.pages.set_permissions(kData + 4096 * h.rng.below(kDataBytes / 4096), true, false);
  for (unsigned k = 0; k < 8; k++)
    h.pages.set_fault(kData + 4096 * h.rng.below(kDataBytes / 4096), 1 + unsigned(h.rng.below(2)));
  for (unsigned k = 0; k < 200; k++) {
    if (h.rng.chance(0.25)) h.program.push_back({random_int(h.rng, 0.0)});
    else random_memory(h, h.program, true, k < 120 ? int(k % 40) : -1);
  }
  dump_registers(h);

  // Every form once more, so that no seed misses one
  for (int pick = 0; pick < 40; pick++) random_memory(h, h.program, true, pick, pick % 10 == 4);
  dump_registers(h);
  return finish_forms(h, kEveryForm);
}

bool test_random_spec(Harness &h) {
  standard_map(h);
  fill_data(h);
  init_registers(h);
  h.host.branch_rate   = 0.15;
  h.host.kill_all_rate = 0.002;
  h.wrong_path = [&h]() {
    std::vector<ProgramEntry> filler;
    if (h.rng.chance(0.5)) random_memory(h, filler, true);
    else filler.push_back({random_int(h.rng, 0.05)});
    return filler.back().request;
  };
  for (unsigned k = 0; k < 200; k++) {
    if (h.rng.chance(0.5)) h.program.push_back({random_int(h.rng, 0.02)});
    else random_memory(h, h.program, true);
  }
  dump_registers(h);
  bool passed = finish(h);
  std::printf("dispatches withdrawn after a kill-all: %u, taken in its cycle: %u\n",
              h.withdrawn_count(), h.kill_all_dispatches);
  h.print_host_cycles();
  return passed;
}

// Fault-only-first loads: a fault at a later element trims vl and keeps
// the old values from there on, a fault at element 0 traps
bool test_fault_first(Harness &h) {
  standard_map(h);
  fill_data(h);
  init_registers(h);
  uint64_t page    = kData + 0x3000;
  uint64_t access  = kData + 0x5000;
  uint64_t segment = kData + 0x7000;
  uint64_t plain   = kData + 0x9000;
  uint64_t partial = kData + 0xb000;
  h.pages.set_fault(page, 1);
  h.pages.set_fault(access, 2);
  h.pages.set_fault(segment, 1);
  h.pages.set_fault(plain, 1);
  h.pages.set_fault(partial, 1);
  unsigned later = unsigned(h.rng.range(1, 63));
  struct Expected {
    size_t   prog;
    unsigned cause;
    uint64_t value;
  };
  std::vector<Expected> expected;
  auto push = [&](const ncv::Request &r, unsigned cause, uint64_t value) {
    expected.push_back({h.program.size(), cause, value});
    h.program.push_back({r});
  };

  // vle64ff and vle32ff over the page fault, then the access fault
  push(make(load_ff(64, 8, 10), 64, 3, 64, true, true, page - 8 * later), 0, later);
  push(make(load_ff(32, 16, 10), 32, 3, 128, false, false, page), 13, 0);
  push(make(load_ff(64, 8, 10), 64, 3, 64, false, true, access - 8 * 20), 0, 20);
  push(make(load_ff(64, 24, 10), 64, 3, 64, true, false, access), 5, 0);

  // Segment forms: vlseg3e16ff with segment 5 on the faulting page, and
  // vlseg2e64ff faulting in its first segment
  push(make(load(16, 8, 10, UNIT, kLumopFirst, true, 3), 16, 1, 64, true, true, segment - 6 * 5), 0,
       5);
  push(make(load(64, 16, 10, UNIT, kLumopFirst, true, 2), 64, 2, 32, false, false, segment - 8), 13,
       0);

  // vlseg4e16ff with segment 3 across the page boundary trims vl to 3, and
  // fields 0 and 1 of segment 3, on the good page, keep their old values.
  // It has its own page, because the host maps a page once a load traps on it.
  push(make(load(16, 24, 10, UNIT, kLumopFirst, true, 4), 16, 0, 32, true, true, partial - 8 * 3 - 4),
       0, 3);

  // An ordinary load over a page fault traps at its element
  push(make(load(64, 24, 10), 64, 3, 64, true, true, plain - 8 * 5), 13, 5);
  dump_registers(h);
  bool passed = finish_forms(h, {"fault-only-first load", "fault-only-first segment load"});

  for (const Expected &e : expected) {
    bool found = false;
    for (const Harness::Trap &trap : h.traps)
      if (trap.prog == e.prog) found = trap.cause == e.cause && trap.vstart == e.value;
    h.checker.expect(found, h.cycle(),
                     "program index " + std::to_string(e.prog) + " did not " +
                         (e.cause ? "trap with cause " + std::to_string(e.cause)
                                  : std::string("trim vl to ") + std::to_string(e.value)));
  }
  return passed && !h.checker.failed();
}

bool test_axi_errors(Harness &h) {
  standard_map(h);
  fill_data(h);
  init_registers(h);
  for (unsigned k = 0; k < 4; k++) {
    uint64_t paddr = kDataPhys + 32 * h.rng.below(4096 / 32);
    h.phys.read_error_blocks[paddr] = h.rng.chance(0.5) ? 2 : 3;
  }
  for (unsigned k = 0; k < 8; k++)
    h.program.push_back({make(load(64, 8 * (k % 4), 10), 64, 3, 64, false, false, kData + 512 * k)});
  dump_registers(h);
  return finish(h);
}

// Resets in mid-traffic: unit and interconnect together with reads in
// flight, then the unit alone once memory is idle. Each reset is followed by
// an APB access in its first cycle and a checked run. Branches are predicted
// throughout, so resets also meet open checkpoints and wrong-path loads.
bool test_reset_traffic(Harness &h) {
  standard_map(h);
  fill_data(h);
  init_registers(h);
  h.host.branch_rate = 0.25;
  h.wrong_path = [&h]() {
    std::vector<ProgramEntry> filler;
    random_memory(h, filler, false);
    return filler.back().request;
  };
  for (unsigned k = 0; k < 40; k++) random_memory(h, h.program, false);
  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  unsigned stop = unsigned(h.rng.range(50, 400));
  for (unsigned k = 0; k < stop; k++) h.step();
  std::printf("reset after %u cycles with %u reads outstanding\n", stop, h.reads_outstanding());

  for (unsigned round = 0; round < 3; round++) {
    bool with_axi = round == 0;
    if (round == 2) h.reset_axi_only(4);
    else h.reset(4, with_axi);

    // The rest of the interrupted program is dropped before the host can
    // dispatch from it again
    h.new_program();
    bool slverr = true;
    h.apb_read(0x000, &slverr);
    h.checker.expect(!slverr, h.cycle(), "APB read in the first cycle after reset");
    init_registers(h);
    for (unsigned k = 0; k < 20; k++) random_memory(h, h.program, true);
    dump_registers(h);
    h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
    h.run_until_done();
    if (h.checker.failed()) break;
    h.final_checks();
    if (h.checker.failed()) break;
  }
  h.print_host_cycles();
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Target tests
// ----------------------------------------------------------------------------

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
  h.pages.map(kScratch, kScratch, 8192, PAGE_4K);
}

// The window ends at the last VRF write of the loaded data. Every 8-byte
// chunk of the stream is random, so a lane word of the register file that
// equals a chunk marks that chunk written.
bool test_bw_vle64(Harness &h) {
  VrfMacros   vrf;
  std::string error = vrf.open();
  if (!error.empty()) {
    h.checker.fail(0, error);
    return false;
  }
  bandwidth_setup(h);
  std::vector<uint8_t> data(16384);
  for (auto &byte : data) byte = uint8_t(h.rng.next());
  h.preload(kStream, data);
  std::unordered_map<uint64_t, size_t> chunks;
  for (size_t k = 0; k < data.size() / 8; k++) {
    uint64_t value = 0;
    for (unsigned b = 0; b < 8; b++) value |= uint64_t(data[8 * k + b]) << (8 * b);
    chunks[value] = k;
  }
  h.checker.expect(chunks.size() == data.size() / 8, 0, "stream chunks are not unique");
  for (unsigned k = 0; k < 32; k++)
    h.program.push_back({make(load(64, 8 * (k % 4), 10), 64, 3, 64, false, false, kStream + 512 * k)});

  std::vector<uint64_t> written(chunks.size(), 0);
  size_t                seen = 0;
  h.on_sample = [&]() {
    if (h.first_dispatch_cycle == 0 || seen == written.size()) return;
    for (unsigned preg = 0; preg < VrfMacros::kPregs; preg++)
      for (unsigned beat = 0; beat < VrfMacros::kBeats; beat++)
        for (unsigned lane = 0; lane < VrfMacros::kLanes; lane++) {
          auto it = chunks.find(vrf.read(preg, beat, lane).data);
          if (it == chunks.end() || written[it->second]) continue;
          written[it->second] = h.cycle() - 1;  // written at the previous edge
          seen++;
        }
  };
  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.run_until_done();
  h.on_sample = nullptr;

  uint64_t last = 0;
  for (uint64_t cycle : written) last = std::max(last, cycle);
  h.checker.expect(seen == written.size(), h.cycle(),
                   std::to_string(written.size() - seen) + " stream words never seen in the VRF");
  uint64_t window = seen == written.size() ? last - h.dispatch_cycles[0] + 1 : 0;
  double   rate   = window ? 16384.0 / double(window) / 32.0 : 0.0;
  std::printf("TARGET vle64 LMUL 8 over 16 KiB: %llu cycles, %.1f%% of 32 B/cycle (target >= 90%%)\n",
              (unsigned long long)window, 100.0 * rate);
  std::printf("       first dispatch at cycle %llu, last VRF write at cycle %llu, last completion "
              "at cycle %llu\n",
              (unsigned long long)h.dispatch_cycles[0], (unsigned long long)last,
              (unsigned long long)h.cmpl_cycles.back());
  dump_registers(h);
  h.run_until_done();
  if (!h.checker.failed()) h.final_checks();
  h.checker.expect(rate >= 0.9, h.cycle(), "vle64 bandwidth below 90%");
  return !h.checker.failed();
}

// The four groups are loaded with random data outside the window, so every
// W beat of a store differs from its neighbours and the memory compare
// catches a misordered beat
bool test_bw_vse64(Harness &h) {
  bandwidth_setup(h);
  std::vector<uint8_t> image(2048);
  for (auto &byte : image) byte = uint8_t(h.rng.next());
  h.preload(kStream + 0x10000, image);
  for (unsigned k = 0; k < 4; k++)
    h.program.push_back({make(load(64, 8 * k, 10), 64, 3, 64, false, false, kStream + 0x10000 + 512 * k)});
  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.run_until_done();
  if (h.checker.failed()) return false;

  size_t first = h.program.size();
  for (unsigned k = 0; k < 32; k++)
    h.program.push_back({make(store(64, 8 * (k % 4), 10), 64, 3, 64, false, false, kStream + 512 * k)});
  h.run_until_done();
  h.final_checks();
  uint64_t window = h.last_w_cycle - h.dispatch_cycles[first] + 1;
  double   rate   = 16384.0 / double(window) / 32.0;
  std::printf("TARGET vse64 LMUL 8 over 16 KiB: %llu cycles, %.1f%% of 32 B/cycle (target >= 90%%)\n",
              (unsigned long long)window, 100.0 * rate);
  h.checker.expect(rate >= 0.9, h.cycle(), "vse64 bandwidth below 90%");
  return !h.checker.failed();
}

// Kill to issue: cycles from the kill cycle to the cycle in which the first
// correct-path instruction is selected from its queue (select_valid with its
// ROB index). The correct-path vadd is dispatched in the kill cycle.
bool test_kill_latency(Harness &h) {
  IssueSelect select;
  std::string error = select.open();
  if (!error.empty()) {
    h.checker.fail(0, error);
    return false;
  }
  h.axi.min_latency   = 400;
  h.axi.max_latency   = 400;
  h.axi.ar_ready      = 1.0;
  h.axi.reorder       = false;
  h.host.dispatch_gap = 0.0;
  h.host.cmpl_ready   = 1.0;
  h.mmu.req_ready     = 1.0;
  h.mmu.max_latency   = 1;
  h.pages.map(kStream, kStream, 2 << 20, PAGE_2M);
  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");

  // Wrong path: 24 vle64 at LMUL 1, each starting 32 bytes before a
  // 128-byte boundary of one page so that it needs two reads. LMUL 1 keeps
  // them within the free physical registers.
  unsigned wrong = 0;
  h.wrong_path = [&wrong]() {
    ncv::Request r = make(load(64, 8 + wrong % 24, 10), 64, 0, 8, false, false,
                          kStream + 0x80 * (2 * wrong + 1) - 32);
    wrong++;
    return r;
  };
  size_t target = h.program.size();
  h.program.push_back({make(opv(0x00, IVI, 3, 2, 1), 64, 0, 8)});
  h.open_branch(2, true, 24);
  uint64_t wait_start = h.cycle();
  while ((h.reads_outstanding() < 48 || wrong < 24) && h.cycle() - wait_start < 300) h.step();
  for (unsigned k = 0; k < 4; k++) h.step();
  unsigned outstanding = h.reads_outstanding();

  uint64_t kill_cycle   = 0;
  uint64_t select_cycle = 0;
  h.on_sample = [&]() {
    if (kill_cycle == 0 && h.last_kill_cycle != 0) kill_cycle = h.last_kill_cycle;
    int rob = h.rob_of(target);
    if (kill_cycle != 0 && select_cycle == 0 && rob >= 0 && select.selects(unsigned(rob)))
      select_cycle = h.cycle();
  };
  h.fire_branch_events();
  h.run_until_done();
  h.on_sample = nullptr;

  int64_t issue = select_cycle ? int64_t(select_cycle - kill_cycle) : -1;
  std::printf("TARGET kill to issue with %u reads outstanding: %lld cycles (target <= 6)\n",
              outstanding, (long long)issue);
  std::printf("       kill in cycle %llu, correct-path select in cycle %llu, %u wrong-path loads\n",
              (unsigned long long)kill_cycle, (unsigned long long)select_cycle, wrong);
  h.checker.expect(outstanding >= 48, h.cycle(), "fewer than 48 reads outstanding at the kill");
  h.checker.expect(select_cycle != 0, h.cycle(), "correct-path instruction never seen selected");
  h.checker.expect(issue >= 0 && issue <= 6, h.cycle(), "kill to issue above 6 cycles");
  return !h.checker.failed();
}

// vl = 0 and vstart >= vl: nothing written, no memory access, scalars
// still returned. The loads and stores point at an unmapped page, so any
// access would trap.
bool test_vl_zero_vstart(Harness &h) {
  standard_map(h);
  init_registers_alu(h);
  const uint64_t unmapped = 0x50000000ull;
  h.program.push_back({make(opv(0x00, IVV, 3, 2, 1), 64, 0, 0)});
  h.program.push_back({make(opv(0x10, MVV, 5, 4, 0x00), 32, 0, 0)});   // vmv.x.s
  h.program.push_back({make(opv(0x10, MVV, 5, 4, 0x10), 32, 0, 0)});   // vcpop.m
  h.program.push_back({make(opv(0x10, MVV, 5, 4, 0x11), 32, 0, 0)});   // vfirst.m
  h.program.push_back({make(opv(0x10, FVV, 5, 6, 0x00), 64, 0, 0)});   // vfmv.f.s
  h.program.push_back({make(opv(0x10, MVX, 7, 0, 0), 16, 0, 0, false, false, 0x1234)});
  h.program.push_back({make(load(64, 8, 10), 64, 3, 0, true, true, unmapped)});
  h.program.push_back({make(store(64, 8, 10), 64, 3, 0, true, true, unmapped)});
  ncv::Request past = make(opv(0x00, IVI, 9, 10, 1), 32, 0, 5, true, true);
  past.vstart       = 5;
  h.program.push_back({past});
  ncv::Request load_past = make(load(64, 16, 10), 64, 0, 4, true, true, unmapped);
  load_past.vstart       = 7;
  h.program.push_back({load_past});
  ncv::Request prestart = make(opv(0x00, IVI, 11, 12, 1), 8, 0, 40, true, true);
  prestart.vstart       = 3;
  h.program.push_back({prestart});
  ncv::Request mask_past = make(opv(0x19, MVV, 13, 14, 15), 8, 0, 10);  // vmand
  mask_past.vstart       = 12;
  h.program.push_back({mask_past});
  dump_registers_scalar(h);
  return finish(h);
}

// Every tail and mask policy at LMUL 8, and indexed accesses whose index
// EMUL is fractional
bool test_policy_lmul8(Harness &h) {
  standard_map(h);
  fill_data(h);
  init_registers(h);
  for (unsigned k = 0; k < 60; k++) {
    bool vta = k & 1;
    bool vma = k & 2;
    if (k % 3 == 0) {
      unsigned     sew = 8u << h.rng.below(4);
      ncv::Request r   = make(opv(0x00, IVV, 8 * unsigned(h.rng.range(1, 3)), 0, 8, false), sew, 3,
                              0, vta, vma);
      r.insn = opv(h.rng.chance(0.5) ? 0x00 : 0x25, IVV, 16, 24, 8, false);
      r.vl   = h.rng.range(0, ncv::vlmax(r.vtype));
      h.program.push_back({r});
    } else {
      // SEW 64 at LMUL 1 with 8-, 16- or 32-bit indices: index EMUL 1/8 to 1/2
      unsigned index_eew = 8u << h.rng.below(3);
      unsigned data_reg  = 8 + 2 * unsigned(h.rng.below(4));
      unsigned index_reg = 20 + unsigned(h.rng.below(4));
      uint64_t mask      = index_eew == 8 ? 0xf8 : 0x3ff8;
      ncv::Request masking = make(opv(0x09, IVX, index_reg, index_reg, 12), index_eew, 0, 0, false,
                                  false, mask);
      masking.vl = ncv::vlmax(masking.vtype);
      h.program.push_back({masking});
      bool         is_store = h.rng.chance(0.4);
      Mop          mop      = h.rng.chance(0.5) ? INDEX_ORD : INDEX_UNORD;
      uint32_t     insn     = is_store ? store(index_eew, data_reg, 10, mop, index_reg, false)
                                       : load(index_eew, data_reg, 10, mop, index_reg, false);
      ncv::Request r = make(insn, 64, 0, 0, vta, vma, kData + 0x8000 + 64 * h.rng.below(8));
      r.vl = h.rng.range(1, 8);
      h.program.push_back({r});
    }
  }
  dump_registers(h);
  return finish_forms(h, {"ordered indexed load", "unordered indexed load", "ordered indexed store",
                          "unordered indexed store"});
}

// Ordered scatter with repeated addresses: the last element wins and every
// write reaches memory in element order
bool test_scatter_repeat(Harness &h) {
  standard_map(h);
  fill_data(h);
  init_registers(h);
  std::vector<uint8_t> index(64 * 8);
  for (unsigned k = 0; k < 64; k++) {
    uint64_t offset = 8 * h.rng.below(6);
    for (unsigned b = 0; b < 8; b++) index[8 * k + b] = uint8_t(offset >> (8 * b));
  }
  h.preload(kData + 0xc000, index);
  h.program.push_back({make(load(64, 16, 10), 64, 3, 64, false, false, kData + 0xc000)});
  h.program.push_back({make(store(64, 8, 10, INDEX_ORD, 16), 64, 3, 64, false, false, kData + 0x100)});
  h.program.push_back({make(store(32, 24, 10, INDEX_ORD, 16, false), 32, 2, 40, false, false,
                            kData + 0x200)});
  h.program.push_back({make(load(64, 0, 10), 64, 0, 8, false, false, kData + 0x100)});
  dump_registers(h);
  return finish_forms(h, {"ordered indexed store"});
}

// A kill while a gather is half returned, then the same region is read on
// the correct path
bool test_kill_gather(Harness &h) {
  standard_map(h);
  fill_data(h);
  init_registers(h);
  h.axi.min_latency = 30;
  h.axi.max_latency = 200;
  std::vector<uint8_t> index(64 * 8);
  for (unsigned k = 0; k < 64; k++) {
    uint64_t offset = 8 * h.rng.below(2048);
    for (unsigned b = 0; b < 8; b++) index[8 * k + b] = uint8_t(offset >> (8 * b));
  }
  h.preload(kData + 0x4000, index);
  h.program.push_back({make(load(64, 16, 10), 64, 3, 64, false, false, kData + 0x4000)});
  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.run_until_done();
  if (h.checker.failed()) return false;

  h.wrong_path = []() {
    return make(load(64, 24, 10, INDEX_UNORD, 16), 64, 3, 64, false, false, kData);
  };
  size_t resume = h.program.size();
  h.program.push_back({make(load(64, 8, 10, INDEX_UNORD, 16), 64, 3, 64, false, false, kData)});
  h.program.push_back({make(opv(0x00, IVV, 0, 8, 16), 64, 3, 64)});
  h.open_branch(1, true, 1);
  uint64_t beats_before = h.r_beats;
  uint64_t start        = h.cycle();
  while (h.r_beats - beats_before < 24 && h.cycle() - start < 5000) h.step();
  h.checker.expect(h.r_beats - beats_before >= 24, h.cycle(), "gather never half returned");
  std::printf("kill after %llu of 64 gather beats\n", (unsigned long long)(h.r_beats - beats_before));
  h.fire_branch_events();
  (void)resume;
  dump_registers(h);
  h.run_until_done();
  if (!h.checker.failed()) h.final_checks();
  h.expect_forms_executed({"unordered indexed load"});
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Commit, resolve and kill in one cycle
// ----------------------------------------------------------------------------

enum class CommitKind { None, Older, Opener, TrapOlder, TrapOpener };
enum class KillKind { None, Tag, All };

struct HostCombination {
  const char *name;
  CommitKind  commit;
  bool        resolve;
  KillKind    kill;
  bool        inside;  // the resolved opener is younger than the killed one
};

// Every legal cycle with two or more operations, named as the harness names
// the cycle it drives
const HostCombination kHostCombinations[] = {
    {"resolve + kill",
     CommitKind::None,       true,  KillKind::Tag,  false},
    {"resolve inside the kill + kill",
     CommitKind::None,       true,  KillKind::Tag,  true},
    {"resolve + kill-all",
     CommitKind::None,       true,  KillKind::All,  false},
    {"commit + resolve",
     CommitKind::Older,      true,  KillKind::None, false},
    {"commit + kill",
     CommitKind::Older,      false, KillKind::Tag,  false},
    {"commit + kill-all",
     CommitKind::Older,      false, KillKind::All,  false},
    {"commit + resolve + kill",
     CommitKind::Older,      true,  KillKind::Tag,  false},
    {"commit + resolve inside the kill + kill",
     CommitKind::Older,      true,  KillKind::Tag,  true},
    {"commit + resolve + kill-all",
     CommitKind::Older,      true,  KillKind::All,  false},
    {"commit of the opener + resolve",
     CommitKind::Opener,     true,  KillKind::None, false},
    {"commit of the opener + resolve + kill",
     CommitKind::Opener,     true,  KillKind::Tag,  false},
    {"commit of the opener + resolve + kill-all",
     CommitKind::Opener,     true,  KillKind::All,  false},
    {"trap commit + resolve",
     CommitKind::TrapOlder,  true,  KillKind::None, false},
    {"trap commit + kill",
     CommitKind::TrapOlder,  false, KillKind::Tag,  false},
    {"trap commit + kill-all",
     CommitKind::TrapOlder,  false, KillKind::All,  false},
    {"trap commit + resolve + kill",
     CommitKind::TrapOlder,  true,  KillKind::Tag,  false},
    {"trap commit + resolve + kill-all",
     CommitKind::TrapOlder,  true,  KillKind::All,  false},
    {"trap commit of the opener + resolve",
     CommitKind::TrapOpener, true,  KillKind::None, false},
    {"trap commit of the opener + resolve + kill",
     CommitKind::TrapOpener, true,  KillKind::Tag,  false},
    {"trap commit of the opener + resolve + kill-all",
     CommitKind::TrapOpener, true,  KillKind::All,  false},
};

// Steps until condition holds, at most limit cycles
bool step_until(Harness &h, const std::function<bool()> &condition, unsigned limit,
                const std::string &what) {
  for (unsigned k = 0; k < limit && !condition(); k++) h.step();
  h.checker.expect(condition(), h.cycle(), what);
  return condition();
}

// Each combination is driven twice on its own window: an older instruction,
// the opener of the resolved tag, a younger one and a mispredicted branch
// whose wrong path the kill discards. Killed tags have wrong-path
// instructions, so a discard the unit misses shows in the register dump.
bool test_commit_resolve_kill(Harness &h) {
  standard_map(h);
  fill_data(h);
  init_registers(h);
  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.run_until_done();
  if (h.checker.failed()) return false;
  h.host.dispatch_after_trap = true;

  // The resolved opener inside a kill is the second wrong-path instruction
  int      inside_tag  = -1;
  unsigned wrong_calls = 0;
  h.wrong_path = [&]() {
    if (++wrong_calls == 2 && inside_tag >= 0) h.open_branch(unsigned(inside_tag), false, 0);
    return random_int(h.rng, 0.0, IntMix::Alu);
  };
  auto alu     = [&h]() { return random_int(h.rng, 0.0, IntMix::Alu); };
  auto illegal = []() { return make(opv(0x01, IVV, 3, 2, 1), 64, 0, 8); };  // reserved funct6
  auto push    = [&h](const ncv::Request &r) {
    h.program.push_back({r});
    return step_until(h, [&h]() { return h.dispatch_idle(); }, 2000, "dispatch never went idle");
  };

  unsigned number = 0;
  for (unsigned round = 0; round < 2 && !h.checker.failed(); round++) {
    for (const HostCombination &c : kHostCombinations) {
      unsigned resolved = number % 4;
      unsigned killed   = (number + 1 + round) % 4;
      number++;
      h.hold_commits = true;

      // Window in program order
      if (c.commit == CommitKind::Older) push(alu());
      if (c.commit == CommitKind::TrapOlder) push(illegal());
      if (c.resolve && !c.inside) {
        h.open_branch(resolved, false, 0);
        push(c.commit == CommitKind::TrapOpener ? illegal() : alu());
      }
      push(alu());
      if (c.kill == KillKind::None) {
        push(alu());
      } else {
        wrong_calls = 0;
        inside_tag  = c.inside ? int(resolved) : -1;
        h.open_branch(killed, true, 3);
        step_until(h, [&h]() { return h.dispatch_idle(); }, 2000, "wrong path never dispatched");
        inside_tag = -1;
      }
      if (c.commit != CommitKind::None)
        step_until(h, [&h]() { return h.oldest_reported(); }, 2000,
                   std::string(c.name) + ": oldest never reported");
      for (uint64_t wait = h.rng.below(8); wait > 0; wait--) h.step();
      if (h.checker.failed()) break;

      // The cycle itself
      Harness::HostCycle cycle;
      cycle.commit     = c.commit != CommitKind::None;
      cycle.resolve    = c.resolve ? int(resolved) : -1;
      cycle.kill       = c.kill == KillKind::Tag ? int(killed) : -1;
      cycle.kill_all   = c.kill == KillKind::All;
      h.directed_cycle = cycle;
      unsigned committed = h.committed_count();
      h.step();
      h.checker.expect(h.last_host_cycle == c.name, h.cycle(),
                       "drove " + h.last_host_cycle + ", expected " + c.name);
      h.checker.expect(h.committed_count() == committed + (cycle.commit ? 1 : 0), h.cycle(),
                       std::string(c.name) + ": commit count");

      // Everything left commits, the discarded instructions dispatched again
      h.hold_commits = false;
      h.run_until_done();
    }
  }

  dump_registers(h);
  h.run_until_done();
  if (!h.checker.failed()) h.final_checks();
  h.print_host_cycles();
  for (const HostCombination &c : kHostCombinations)
    h.checker.expect(h.host_cycles[c.name] >= 2, h.cycle(),
                     std::string(c.name) + " driven less than twice");
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Register file bit flips
// ----------------------------------------------------------------------------

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

struct WordLocation {
  unsigned preg = 0;
  unsigned beat = 0;
  unsigned lane = 0;
  unsigned log_loc() const { return (preg << 3) | (beat << 2) | lane; }
};

// Every lane word of the register file that holds value
std::vector<WordLocation> find_words(const VrfMacros &vrf, uint64_t value) {
  std::vector<WordLocation> found;
  for (unsigned preg = 0; preg < VrfMacros::kPregs; preg++)
    for (unsigned beat = 0; beat < VrfMacros::kBeats; beat++)
      for (unsigned lane = 0; lane < VrfMacros::kLanes; lane++)
        if (vrf.read(preg, beat, lane).data == value) found.push_back({preg, beat, lane});
  return found;
}

// Reads elements 0 to count - 1 of reg at SEW 64 through vmv.x.s and an
// in-place vslidedown
void read_back(Harness &h, unsigned reg, unsigned count) {
  for (unsigned element = 0; element < count; element++) {
    h.program.push_back({make(opv(0x10, MVV, 10, reg, 0x00), 64, 0, 8)});
    h.program.push_back({make(opv(0x0f, IVI, reg, reg, 1), 64, 0, 8)});
  }
}

bool secded_start(Harness &h, VrfMacros &vrf) {
  std::string error = vrf.open();
  if (!error.empty()) {
    h.checker.fail(0, error);
    return false;
  }
  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.apb_write(NCV_RAS_IRQ_ENABLE_OFFSET, NCV_RAS_CLASS_MASK);
  return !h.checker.failed();
}

// Checks one logged VRF event of class cls at location and the counters
void check_vrf_log(Harness &h, unsigned cls, const WordLocation &location, unsigned count) {
  for (unsigned k = 0; k < 4; k++) h.step();
  uint32_t status = h.apb_read(NCV_RAS_LOG_STATUS_OFFSET);
  uint32_t loc    = h.apb_read(NCV_RAS_LOG_LOC_OFFSET);
  uint32_t ce     = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_VRF_CE));
  uint32_t ue     = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_VRF_UE));
  uint32_t irq    = h.apb_read(NCV_RAS_IRQ_STATUS_OFFSET);
  uint32_t addr   = h.apb_read(NCV_RAS_LOG_ADDR_LO_OFFSET);
  std::printf("RAS log status %08x loc %04x, VRF_CE %u, VRF_UE %u, irq status %03x, "
              "expected loc %04x (preg %u beat %u lane %u)\n",
              status, loc, ce, ue, irq, location.log_loc(), location.preg, location.beat,
              location.lane);
  unsigned logged_class = (status & NCV_RAS_LOG_CLASS_MASK) >> NCV_RAS_LOG_CLASS_SHIFT;
  h.checker.expect(status & NCV_RAS_LOG_VALID, h.cycle(), "RAS log not valid");
  h.checker.expect(!(status & NCV_RAS_LOG_OVERFLOW), h.cycle(), "RAS log overflow");
  h.checker.expect(logged_class == cls, h.cycle(),
                   "RAS log class " + std::to_string(logged_class) + ", expected " +
                       std::to_string(cls));
  h.checker.expect(loc == location.log_loc(), h.cycle(), "RAS log location " + hex(loc));
  h.checker.expect(addr == 0, h.cycle(), "RAS log address not zero for a VRF event");
  unsigned expected_ce = cls == NCV_RAS_CLASS_VRF_CE ? count : 0;
  unsigned expected_ue = cls == NCV_RAS_CLASS_VRF_UE ? count : 0;
  h.checker.expect(ce == expected_ce, h.cycle(), "VRF_CE count " + std::to_string(ce));
  h.checker.expect(ue == expected_ue, h.cycle(), "VRF_UE count " + std::to_string(ue));
  h.checker.expect(irq == (1u << cls), h.cycle(), "RAS status " + hex(irq));
  h.checker.expect(h.ras_irq(), h.cycle(), "ras_irq_o low with the status bit enabled");

  // Clear the status and the log, so the final checks see no interrupt
  h.apb_write(NCV_RAS_IRQ_STATUS_OFFSET, NCV_RAS_CLASS_MASK);
  h.apb_write(NCV_RAS_LOG_STATUS_OFFSET, NCV_RAS_LOG_VALID);
  h.step();
  h.checker.expect(!h.ras_irq(), h.cycle(), "ras_irq_o still high after the status is cleared");
}

// A single-bit flip in one lane word of v1 is corrected on its one read and
// counted once as VRF_CE with its register, beat and lane
bool test_secded_single(Harness &h) {
  VrfMacros vrf;
  if (!secded_start(h, vrf)) return false;
  const uint64_t pattern = h.rng.next() | 1;
  h.program.push_back({make(opv(0x17, IVX, 1, 0, 10), 64, 0, 8, false, false, pattern)});
  h.run_until_done();
  for (unsigned k = 0; k < 8; k++) h.step();

  std::vector<WordLocation> words = find_words(vrf, pattern);
  h.checker.expect(words.size() == 8, h.cycle(),
                   "v1 pattern found in " + std::to_string(words.size()) + " lane words, expected 8");
  if (words.empty()) return false;
  WordLocation target = words[h.rng.below(words.size())];
  unsigned     bit    = unsigned(h.rng.below(VrfMacros::kWordBits));
  VrfMacros::Word before = vrf.read(target.preg, target.beat, target.lane);
  vrf.flip(target.preg, target.beat, target.lane, bit);
  VrfMacros::Word after = vrf.read(target.preg, target.beat, target.lane);
  h.checker.expect(before.data != after.data || before.check != after.check, h.cycle(),
                   "bit flip did not reach the macro");
  std::printf("flipped bit %u of preg %u beat %u lane %u\n", bit, target.preg, target.beat,
              target.lane);

  // One read of every v1 word, then v2 is read back through scalar moves
  h.program.push_back({make(opv(0x00, IVI, 2, 1, 0), 64, 0, 8)});
  read_back(h, 2, 8);
  h.run_until_done();
  if (h.checker.failed()) return false;
  check_vrf_log(h, NCV_RAS_CLASS_VRF_CE, target, 1);
  h.final_checks();
  return !h.checker.failed();
}

// A double-bit flip in v16 (LMUL 8) read by a vadd that chains on a vmul:
// the vadd completes with a hardware error, VRF_UE is counted once and
// logged with the word's register, beat and lane, and the vmul result and
// the instructions after the trap are unaffected
bool test_secded_double(Harness &h) {
  VrfMacros   vrf;
  IssueSelect select;
  if (!secded_start(h, vrf)) return false;
  std::string error = select.open();
  if (!error.empty()) {
    h.checker.fail(0, error);
    return false;
  }
  const uint64_t pattern = h.rng.next() | 1;
  h.program.push_back({make(opv(0x17, IVX, 0, 0, 10), 64, 3, 64, false, false, 3)});
  h.program.push_back({make(opv(0x17, IVX, 8, 0, 10), 64, 3, 64, false, false, 0x1234567)});
  h.program.push_back({make(opv(0x17, IVX, 16, 0, 10), 64, 3, 64, false, false, pattern)});
  h.run_until_done();
  for (unsigned k = 0; k < 8; k++) h.step();

  std::vector<WordLocation> words = find_words(vrf, pattern);
  h.checker.expect(words.size() == 64, h.cycle(),
                   "v16 pattern found in " + std::to_string(words.size()) + " lane words, expected 64");
  if (words.empty()) return false;
  WordLocation target = words[h.rng.below(words.size())];
  auto [first, second] = uncorrectable_pair(h.rng, VrfMacros::kWordBits);
  vrf.flip(target.preg, target.beat, target.lane, first);
  vrf.flip(target.preg, target.beat, target.lane, second);
  std::printf("flipped bits %u and %u of preg %u beat %u lane %u\n", first, second, target.preg,
              target.beat, target.lane);

  // vmul.vv v24, v8, v0, then vadd.vv v0, v24, v16 chained on it
  size_t producer = h.program.size();
  h.program.push_back({make(opv(0x25, MVV, 24, 8, 0), 64, 3, 64)});
  size_t consumer = h.program.size();
  h.program.push_back({make(opv(0x00, IVV, 0, 24, 16), 64, 3, 64)});
  h.hw_error_expected.insert(consumer);
  h.program.push_back({make(opv(0x00, IVI, 4, 8, 1), 64, 0, 8)});
  read_back(h, 24, 4);
  read_back(h, 4, 2);

  uint64_t consumer_select = 0;
  h.on_sample = [&]() {
    int rob = h.rob_of(consumer);
    if (consumer_select == 0 && rob >= 0 && select.selects(unsigned(rob)))
      consumer_select = h.cycle();
  };
  h.run_until_done();
  h.on_sample = nullptr;
  if (h.checker.failed()) return false;

  uint64_t producer_done = h.cmpl_cycles.size() > producer ? h.cmpl_cycles[producer] : 0;
  std::printf("vadd selected in cycle %llu, vmul completed in cycle %llu\n",
              (unsigned long long)consumer_select, (unsigned long long)producer_done);
  h.checker.expect(consumer_select != 0 && consumer_select < producer_done, h.cycle(),
                   "the vadd did not issue before the vmul completed, so it was not chained");
  check_vrf_log(h, NCV_RAS_CLASS_VRF_UE, target, 1);
  h.final_checks();
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Directed strided, indexed and segment accesses
// ----------------------------------------------------------------------------

struct AccessForm {
  bool     store = false;
  Mop      mop   = UNIT;
  unsigned eew   = 64;  // data EEW, index EEW for indexed forms
  unsigned nf    = 1;
};

// Strides in units of the segment size, with page-crossing and odd ones
int64_t pick_stride(Rng &rng, unsigned segment_bytes, uint64_t vl) {
  int64_t stride = 0;
  switch (rng.below(6)) {
    case 0: stride = 0; break;
    case 1: stride = int64_t(segment_bytes); break;
    case 2: stride = int64_t(segment_bytes) * int64_t(rng.range(2, 9)); break;
    case 3: stride = 4096 + 8 * int64_t(rng.range(1, 8)); break;
    case 4: stride = int64_t(segment_bytes) + int64_t(rng.range(1, 7)); break;
    default: stride = int64_t(rng.range(1, 300)); break;
  }
  if (rng.chance(0.4)) stride = -stride;

  // Every element stays within 24 KiB of the base
  while (vl > 1 && uint64_t(stride < 0 ? -stride : stride) * (vl - 1) > 0x6000) stride /= 2;
  return stride;
}

// Appends one access of the form at the given SEW and LMUL, with random
// registers, mask, policies, vl, vstart and base. Index groups are masked
// first so that offsets stay below 16 KiB. Returns false when no register
// choice makes it legal.
bool push_access(Harness &h, const AccessForm &form, unsigned sew, int lmul) {
  Rng &rng = h.rng;
  for (unsigned attempt = 0; attempt < 400; attempt++) {
    bool     indexed = form.mop == INDEX_ORD || form.mop == INDEX_UNORD;
    unsigned reg     = unsigned(rng.below(32));
    unsigned index   = unsigned(rng.below(32));
    bool     vm      = rng.chance(0.6);
    unsigned field   = indexed ? index : form.mop == STRIDED ? 11 : 0;
    uint32_t insn    = form.store ? store(form.eew, reg, 10, form.mop, field, vm, form.nf)
                                  : load(form.eew, reg, 10, form.mop, field, vm, form.nf);
    ncv::Request r = make(insn, sew, lmul, 0, rng.chance(0.5), rng.chance(0.5));
    ncv::Decoded d = ncv::decode(r.insn, r.vtype);
    if (!d.legal) continue;

    r.vl = random_vl(rng, r.vtype);
    if (rng.chance(0.1) && r.vl > 1) r.vstart = rng.below(r.vl);
    const ncv::Operand &data = form.store ? d.src3 : d.dst;
    unsigned segment    = form.nf * data.eew / 8;
    int64_t  stride     = form.mop == STRIDED ? pick_stride(rng, segment, r.vl) : 0;
    r.rs2               = uint64_t(stride);

    // Base near the middle of a region, misaligned in one case out of four,
    // in the 4 KiB pages or in the 1 GiB page
    uint64_t region = rng.chance(0.25) ? kHuge : kData;
    r.rs1           = region + 0x7000 + rng.below(0x2000);
    r.rs1 &= rng.chance(0.75) ? ~uint64_t(data.eew / 8 - 1) : ~0ull;

    if (indexed) {
      uint64_t mask = d.src2.eew == 8 ? 0xff : 0x3ff8;
      ncv::Request masking = make(opv(0x09, IVX, d.src2.reg, d.src2.reg, 12), d.src2.eew,
                                  d.src2.emul, 0, false, false, mask);
      masking.vl = ncv::vlmax(masking.vtype);
      h.program.push_back({masking});
    }
    if (h.verbose)
      std::printf("program %zu: insn %08x base %llx stride %lld vl %llu vstart %llu vtype %llx\n",
                  h.program.size(), r.insn, (unsigned long long)r.rs1, (long long)stride,
                  (unsigned long long)r.vl, (unsigned long long)r.vstart,
                  (unsigned long long)r.vtype.raw);
    h.program.push_back({r});
    return true;
  }
  return false;
}

// Legal SEW for a data or index EEW at an LMUL, -1 when none
int sew_for(Rng &rng, unsigned eew, int lmul, bool indexed, unsigned nf) {
  std::vector<unsigned> choices;
  for (unsigned sew = 8; sew <= 64; sew *= 2) {
    int emul = lmul + int(__builtin_ctz(eew)) - int(__builtin_ctz(sew));
    int data = indexed ? lmul : emul;
    if (lmul < 0 && sew > (64u >> -lmul)) continue;
    if (emul < -3 || emul > 3) continue;
    if (int(nf) * (1 << std::max(data, 0)) > 8) continue;
    choices.push_back(sew);
  }
  return choices.empty() ? -1 : int(choices[rng.below(choices.size())]);
}

void directed_setup(Harness &h) {
  standard_map(h);
  fill_data(h);
  init_registers(h);
}

// Strided loads and stores at every EEW and LMUL, with zero, negative,
// odd and page-crossing strides
bool test_mem_strided(Harness &h) {
  directed_setup(h);
  unsigned count = 0;
  for (unsigned eew = 8; eew <= 64; eew *= 2)
    for (int lmul = -3; lmul <= 3; lmul++)
      for (bool is_store : {false, true}) {
        int sew = sew_for(h.rng, eew, lmul, false, 1);
        if (sew < 0) continue;
        AccessForm form{is_store, STRIDED, eew, 1};
        count += push_access(h, form, unsigned(sew), lmul);
        if (h.rng.chance(0.3)) h.program.push_back({random_int(h.rng, 0.0)});
      }
  std::printf("%u strided accesses\n", count);
  dump_registers(h);
  return finish_forms(h, {"strided load", "strided store"});
}

// Ordered and unordered gathers and scatters for every index EEW and SEW,
// fractional index EMUL included
bool test_mem_indexed(Harness &h) {
  directed_setup(h);
  unsigned count = 0;
  for (unsigned eew = 8; eew <= 64; eew *= 2)
    for (unsigned sew = 8; sew <= 64; sew *= 2)
      for (unsigned kind = 0; kind < 4; kind++) {
        std::vector<int> lmuls;
        for (int lmul = -3; lmul <= 3; lmul++) {
          int emul = lmul + int(__builtin_ctz(eew)) - int(__builtin_ctz(sew));
          if (lmul < 0 && sew > (64u >> -lmul)) continue;
          if (emul >= -3 && emul <= 3) lmuls.push_back(lmul);
        }
        int        lmul = lmuls[h.rng.below(lmuls.size())];
        AccessForm form{kind >= 2, kind % 2 ? INDEX_ORD : INDEX_UNORD, eew, 1};
        count += push_access(h, form, sew, lmul);
      }
  std::printf("%u indexed accesses\n", count);
  dump_registers(h);
  return finish_forms(h, {"ordered indexed load", "ordered indexed store", "unordered indexed load",
                          "unordered indexed store"});
}

// Unit-stride, strided and indexed segment accesses with two to eight fields
bool test_mem_segment(Harness &h) {
  directed_setup(h);
  unsigned count = 0;
  const Mop mops[] = {UNIT, STRIDED, INDEX_ORD, INDEX_UNORD};
  for (unsigned nf = 2; nf <= 8; nf++)
    for (Mop mop : mops)
      for (bool is_store : {false, true}) {
        bool indexed = mop == INDEX_ORD || mop == INDEX_UNORD;
        for (unsigned attempt = 0; attempt < 20; attempt++) {
          unsigned eew  = 8u << h.rng.below(4);
          int      lmul = int(h.rng.range(0, 6)) - 3;
          int      sew  = sew_for(h.rng, eew, lmul, indexed, nf);
          if (sew < 0) continue;
          AccessForm form{is_store, mop, eew, nf};
          if (push_access(h, form, unsigned(sew), lmul)) {
            count++;
            break;
          }
        }
      }
  std::printf("%u segment accesses\n", count);
  dump_registers(h);
  return finish_forms(h, {"unit-stride segment load", "unit-stride segment store",
                          "strided segment load", "strided segment store",
                          "ordered indexed segment load", "ordered indexed segment store",
                          "unordered indexed segment load", "unordered indexed segment store"});
}

// ----------------------------------------------------------------------------
// Faults on strided, indexed and segment accesses
// ----------------------------------------------------------------------------

constexpr uint64_t kFaultRegion = 0xc0000000ull;  // 32 KiB per case
constexpr uint64_t kCaseBytes   = 0x8000;
constexpr uint64_t kIndexTable  = 0x81001000ull;  // in the kInit pages

enum class FaultKind { Page, Access, SlvErr, DecErr };

struct FaultCase {
  unsigned  form     = 0;  // gather, scatter, strided load, strided store, segment load, segment store
  FaultKind kind     = FaultKind::Page;
  unsigned  element  = 0;
  size_t    prog     = 0;
  uint64_t  address  = 0;  // first byte of the faulting element
};

const char *const kFaultForms[] = {"gather", "scatter", "strided load", "strided store",
                                   "segment load", "segment store"};

// Appends the access of one case at SEW 64, LMUL 1 and vl 8, with element e
// alone on page e of its region (page 1 for the segment forms)
void push_fault_case(Harness &h, FaultCase &c, unsigned number) {
  uint64_t region = kFaultRegion + number * kCaseBytes;
  bool     is_store = c.form % 2 == 1;
  uint64_t base     = region + 8 * h.rng.below(4);
  std::vector<uint64_t> offsets(8);
  switch (c.form) {
    case 0:
    case 1: {
      for (unsigned e = 0; e < 8; e++) offsets[e] = 4096 * e + 32 * h.rng.below(100);
      std::vector<uint8_t> table(64);
      for (unsigned e = 0; e < 8; e++)
        for (unsigned b = 0; b < 8; b++) table[8 * e + b] = uint8_t(offsets[e] >> (8 * b));
      h.preload(kIndexTable + 64 * number, table);
      h.program.push_back({make(load(64, 16, 10), 64, 0, 8, false, false, kIndexTable + 64 * number)});
      uint32_t insn = is_store ? store(64, 8, 10, INDEX_ORD, 16) : load(64, 8, 10, INDEX_UNORD, 16);
      c.prog        = h.program.size();
      h.program.push_back({make(insn, 64, 0, 8, true, true, base)});
      c.address = base + offsets[c.element];
      break;
    }
    case 2:
    case 3: {
      uint64_t stride = 4096 + 64;
      uint32_t insn   = is_store ? store(64, 8, 10, STRIDED, 11) : load(64, 8, 10, STRIDED, 11);
      c.prog          = h.program.size();
      h.program.push_back({make(insn, 64, 0, 8, true, true, base, stride)});
      c.address = base + c.element * stride;
      break;
    }
    default: {
      // Three 64-bit fields, segment e starting the second page
      base          = region + 4096 - 24 * c.element;
      uint32_t insn = is_store ? store(64, 8, 10, UNIT, 0, true, 3) : load(64, 8, 10, UNIT, 0, true, 3);
      c.prog        = h.program.size();
      h.program.push_back({make(insn, 64, 0, 8, true, true, base)});
      c.address = region + 4096;
      break;
    }
  }
}

void inject_fault(Harness &h, const FaultCase &c) {
  bool     is_store = c.form % 2 == 1;
  uint64_t block    = c.address & ~31ull;
  switch (c.kind) {
    case FaultKind::Page: h.pages.set_fault(c.address, 1); break;
    case FaultKind::Access: h.pages.set_fault(c.address, 2); break;
    default: {
      unsigned resp = c.kind == FaultKind::SlvErr ? 2 : 3;
      if (is_store) h.phys.write_error_blocks[block] = resp;
      else h.phys.read_error_blocks[block] = resp;
      break;
    }
  }
}

// Page faults, access faults, SLVERR and DECERR at element 0 and at a later
// element of each form. Every faulting access is restarted from vstart by
// the host, and the final memory must equal a run without faults. Store
// responses with an error are not precise and are only logged.
bool test_mem_faults(Harness &h) {
  h.pages.map(kFaultRegion, kFaultRegion, 48 * kCaseBytes, PAGE_4K);
  standard_map(h);
  std::vector<uint8_t> data(48 * kCaseBytes);
  for (auto &byte : data) byte = uint8_t(h.rng.next());
  h.preload(kFaultRegion, data);

  std::vector<FaultCase> cases;
  for (unsigned form = 0; form < 6; form++)
    for (unsigned kind = 0; kind < 4; kind++)
      for (unsigned later = 0; later < 2; later++) {
        FaultCase c;
        c.form    = form;
        c.kind    = FaultKind(kind);
        c.element = later ? unsigned(h.rng.range(1, 7)) : 0;
        cases.push_back(c);
      }
  init_registers(h);
  for (unsigned k = 0; k < cases.size(); k++) {
    push_fault_case(h, cases[k], k);
    if (cases[k].form % 2 == 0) dump_registers(h);
  }
  dump_registers(h);
  std::vector<ProgramEntry> program = h.program;
  for (const FaultCase &c : cases) inject_fault(h, c);
  std::set<uint64_t> write_errors;
  for (auto &entry : h.phys.write_error_blocks) write_errors.insert(entry.first);

  bool passed = finish(h);
  h.expect_forms_executed({"unordered indexed load", "ordered indexed store", "strided load",
                           "strided store", "unit-stride segment load",
                           "unit-stride segment store"});

  // Each precise fault trapped at its element, each write error was logged
  unsigned write_error_cases = 0;
  for (const FaultCase &c : cases) {
    bool     is_store = c.form % 2 == 1;
    unsigned cause    = is_store ? 0 : 5;
    if (c.kind == FaultKind::Page) cause = is_store ? 15 : 13;
    if (c.kind == FaultKind::Access) cause = is_store ? 7 : 5;
    if (!cause) write_error_cases++;
    bool found = false;
    for (const Harness::Trap &trap : h.traps)
      if (trap.prog == c.prog) found = trap.cause == cause && trap.vstart == c.element;
    if (cause)
      h.checker.expect(found, h.cycle(),
                       std::string(kFaultForms[c.form]) + " with fault kind " +
                           std::to_string(unsigned(c.kind)) + " did not trap with cause " +
                           std::to_string(cause) + " at element " + std::to_string(c.element));
  }
  uint32_t logged = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_WR_ERR));
  std::printf("%zu fault cases, %zu traps, %u write errors logged of %u\n", cases.size(),
              h.traps.size(), logged, write_error_cases);
  h.checker.expect(logged == write_error_cases, h.cycle(),
                   "write error count " + std::to_string(logged));
  h.apb_write(NCV_RAS_IRQ_STATUS_OFFSET, NCV_RAS_CLASS_MASK);
  h.apb_write(NCV_RAS_LOG_STATUS_OFFSET, NCV_RAS_LOG_VALID);
  if (h.checker.failed()) return false;

  // The same program without faults, from the same memory
  std::unordered_map<uint64_t, uint8_t> faulted;
  for (auto &entry : h.phys.contents()) faulted[entry.first] = entry.second;
  h.phys.write_error_blocks.clear();
  h.preload(kFaultRegion, data);
  h.new_program();
  h.program = program;
  h.traps.clear();
  passed = finish(h);
  unsigned differ = 0;
  for (auto &entry : faulted) {
    if (write_errors.count(entry.first & ~31ull)) continue;
    if (h.phys.read8(entry.first) != entry.second) differ++;
  }
  h.checker.expect(differ == 0, h.cycle(),
                   std::to_string(differ) + " bytes differ from the run without faults");
  h.checker.expect(h.traps.empty(), h.cycle(), "trap in the run without faults");
  return passed && !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Poisoned index and store data words
// ----------------------------------------------------------------------------

// Flips two bits of the one lane word holding value. Returns false when the
// value is not held in exactly one word.
bool poison_word(Harness &h, VrfMacros &vrf, uint64_t value) {
  std::vector<WordLocation> words = find_words(vrf, value);
  h.checker.expect(words.size() == 1, h.cycle(),
                   "word " + hex(value) + " found " + std::to_string(words.size()) + " times");
  if (words.size() != 1) return false;
  auto [first, second] = uncorrectable_pair(h.rng, VrfMacros::kWordBits);
  vrf.flip(words[0].preg, words[0].beat, words[0].lane, first);
  vrf.flip(words[0].preg, words[0].beat, words[0].lane, second);
  std::printf("flipped bits %u and %u of preg %u beat %u lane %u\n", first, second, words[0].preg,
              words[0].beat, words[0].lane);
  return true;
}

// Checks that the poisoned word was counted, clears the RAS status and
// compares memory
bool poison_finish(Harness &h) {
  if (h.checker.failed()) return false;
  for (unsigned k = 0; k < 4; k++) h.step();
  uint32_t ue = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_VRF_UE));
  std::printf("VRF_UE count %u\n", ue);
  h.checker.expect(ue >= 1, h.cycle(), "poisoned word not counted as VRF_UE");
  h.apb_write(NCV_RAS_IRQ_STATUS_OFFSET, NCV_RAS_CLASS_MASK);
  h.apb_write(NCV_RAS_LOG_STATUS_OFFSET, NCV_RAS_LOG_VALID);
  h.step();
  h.final_checks();
  return !h.checker.failed();
}

// Whole-register stores of every group but the poisoned one at v16
void dump_clean_groups(Harness &h, unsigned poisoned) {
  for (unsigned reg = 0; reg < 32; reg += 8)
    if (reg != poisoned)
      h.program.push_back({make(store_whole(reg, 10, 8), 64, 0, 0, false, false, kScratch + reg * 64)});
}

// A double-bit error in one index word of v16: the gather and then the
// ordered scatter that use it fault with cause 19 at that element, send
// nothing for it and keep the elements below
bool test_poison_index(Harness &h) {
  VrfMacros vrf;
  if (!secded_start(h, vrf)) return false;
  standard_map(h);
  fill_data(h);
  init_registers(h);
  std::vector<uint8_t> table(64);
  std::vector<uint64_t> offsets;
  while (offsets.size() < 8) {
    uint64_t offset = 0x10000000ull | (8 * h.rng.below(0x800));
    if (std::find(offsets.begin(), offsets.end(), offset) == offsets.end()) offsets.push_back(offset);
  }
  for (unsigned e = 0; e < 8; e++)
    for (unsigned b = 0; b < 8; b++) table[8 * e + b] = uint8_t(offsets[e] >> (8 * b));
  h.preload(kData + 0xf000, table);
  h.program.push_back({make(load(64, 16, 10), 64, 0, 8, false, false, kData + 0xf000)});
  h.run_until_done();
  for (unsigned k = 0; k < 8; k++) h.step();
  if (h.checker.failed()) return false;

  unsigned element = unsigned(h.rng.range(1, 7));
  if (!poison_word(h, vrf, offsets[element])) return false;
  std::printf("poisoned index element %u\n", element);

  // Offsets carry bit 28, so the base brings them back into the data pages
  uint64_t base = kData + 0x4000 - 0x10000000ull;
  h.hw_error_at[h.program.size()] = element;
  h.program.push_back({make(load(64, 8, 10, INDEX_UNORD, 16), 64, 0, 8, true, true, base)});
  h.hw_error_at[h.program.size()] = element;
  h.program.push_back({make(store(64, 24, 10, INDEX_ORD, 16), 64, 0, 8, true, true, base)});
  dump_clean_groups(h, 16);
  h.run_until_done();
  h.expect_forms_executed({"unordered indexed load", "ordered indexed store"});
  return poison_finish(h);
}

// A double-bit error in one data word of a vse64: the store completes with
// a hardware error at that element and writes only the elements below
bool test_poison_store(Harness &h) {
  VrfMacros vrf;
  if (!secded_start(h, vrf)) return false;
  standard_map(h);
  init_registers(h);
  std::vector<uint64_t> values;
  while (values.size() < 8) values.push_back(h.rng.next());
  std::vector<uint8_t> bytes(64);
  for (unsigned e = 0; e < 8; e++)
    for (unsigned b = 0; b < 8; b++) bytes[8 * e + b] = uint8_t(values[e] >> (8 * b));
  h.preload(kData + 0xe000, bytes);
  h.program.push_back({make(load(64, 16, 10), 64, 0, 8, false, false, kData + 0xe000)});
  h.run_until_done();
  for (unsigned k = 0; k < 8; k++) h.step();
  if (h.checker.failed()) return false;

  unsigned element = unsigned(h.rng.range(1, 7));
  if (!poison_word(h, vrf, values[element])) return false;
  std::printf("poisoned data element %u\n", element);
  h.hw_error_at[h.program.size()] = element;
  h.hw_error_data.insert(h.program.size());
  h.program.push_back({make(store(64, 16, 10), 64, 0, 8, false, false, kData + 0xd000)});
  dump_clean_groups(h, 16);
  h.run_until_done();
  return poison_finish(h);
}

}  // namespace

// Reset, run the program to its end and make the final checks
bool finish(Harness &h) {
  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.run_until_done();
  if (!h.checker.failed()) h.final_checks();
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------

const std::map<std::string, TestFunction> &tests() {
  static const std::map<std::string, TestFunction> registry = {
      {"reset_apb", test_reset_apb},
      {"illegal", test_illegal},
      {"vadd_single", test_vadd_single},
      {"vle64_single", test_vle64_single},
      {"copy_m8", test_copy_m8},
      {"random_int", test_random_int},
      {"random_fp", test_random_fp},
      {"random_alu", test_random_alu},
      {"random_perm", test_random_perm},
      {"random_mem", test_random_mem},
      {"random_spec", test_random_spec},
      {"fault_first", test_fault_first},
      {"axi_errors", test_axi_errors},
      {"reset_traffic", test_reset_traffic},
      {"bw_vle64", test_bw_vle64},
      {"bw_vse64", test_bw_vse64},
      {"kill_latency", test_kill_latency},
      {"vl_zero_vstart", test_vl_zero_vstart},
      {"policy_lmul8", test_policy_lmul8},
      {"scatter_repeat", test_scatter_repeat},
      {"kill_gather", test_kill_gather},
      {"commit_resolve_kill", test_commit_resolve_kill},
      {"secded_single", test_secded_single},
      {"secded_double", test_secded_double},
      {"watchdog", test_watchdog},
      {"fma_chain", test_fma_chain}, {"gather", test_gather},
      {"mem_strided", test_mem_strided},
      {"mem_indexed", test_mem_indexed},
      {"mem_segment", test_mem_segment},
      {"mem_faults", test_mem_faults},
      {"poison_index", test_poison_index},
      {"poison_store", test_poison_store},
      {"reads_outstanding", test_reads_outstanding},
      {"r2_kill_producer", test_r2_kill_producer},
      {"r2_report_last_write", test_r2_report_last_write},
      {"r3_mixed_lmul", test_r3_mixed_lmul},
      {"secded_fma", test_secded_fma},
      {"secded_reduction", test_secded_reduction},
      {"secded_fp_reduction", test_secded_fp_reduction},
      {"secded_fp_reduction_sources", test_secded_fp_reduction_sources},
      {"random_fp_reduction", test_random_fp_reduction},
      {"random_fp_reduction_spec", test_random_fp_reduction_spec},
      {"random_fp_reduction_kill_all", test_random_fp_reduction_kill_all},
      {"ras_collisions", test_ras_collisions},
      {"mem_matrix_strided", test_mem_matrix_strided},
      {"mem_matrix_indexed", test_mem_matrix_indexed},
      {"mem_matrix_segment", test_mem_matrix_segment},
      {"mem_matrix_segment_indexed", test_mem_matrix_segment_indexed},
      {"mem_backpressure", test_mem_backpressure},
      {"mem_faults_forms", test_mem_faults_forms},
      {"fault_first_gather", test_fault_first_gather},
      {"reset_traffic_stores", test_reset_traffic_stores},
      {"poison_store_forms", test_poison_store_forms},
      {"row_reuse_held", test_row_reuse_held},
      {"row_reuse_inactive_segment_strided", test_row_reuse_inactive_segment_strided},
      {"row_reuse_inactive_segment_unit", test_row_reuse_inactive_segment_unit},
      {"row_reuse_inactive_unit_strided", test_row_reuse_inactive_unit_strided},
      {"row_reuse_inactive_strided_strided", test_row_reuse_inactive_strided_strided},
      {"row_reuse_inactive_strided_unit", test_row_reuse_inactive_strided_unit},
      {"row_reuse_random", test_row_reuse_random},
      {"ring_lap_skip", test_ring_lap_skip},
      {"ring_lap_skip_second", test_ring_lap_skip_second},
      {"ring_lap_skip_segment", test_ring_lap_skip_segment},
      {"ring_lap_random", test_ring_lap_random},
      {"store_load_order", test_store_load_order},
      {"gather_index_widths", test_gather_index_widths},
      {"fp_special", test_fp_special},
      {"int_extend", test_int_extend},
      {"ras_log", test_ras_log},
      {"ldb_single", test_ldb_single},
      {"ldb_double", test_ldb_double},
      {"ldb_double_first", test_ldb_double_first},
      {"stb_single", test_stb_single},
      {"stb_double", test_stb_double},
      {"ldb_two_classes", test_ldb_two_classes},
      {"ldb_double_unused", test_ldb_double_unused},
      {"buffer_collisions", test_buffer_collisions},
      {"stride_x0", test_stride_x0},
      {"fault_first_trim", test_fault_first_trim},
      {"late_b_unit_reset", test_late_b_unit_reset},
      {"late_b_unit_reset_reuse", test_late_b_unit_reset_reuse},
      {"late_r_unit_reset", test_late_r_unit_reset},
      {"idle_ar_held", test_idle_ar_held},
      {"idle_ar_held_unit_reset", test_idle_ar_held_unit_reset},
      {"idle_aw_held", test_idle_aw_held},
      {"idle_aw_held_unit_reset", test_idle_aw_held_unit_reset},
      {"expire_rows_reused", test_expire_rows_reused},
      {"lost_write", test_lost_write},
      {"lost_write_chained", test_lost_write_chained},
      {"poison_mask", test_poison_mask},
      {"strided_store_long", test_strided_store_long},
      {"bw_copy", test_bw_copy},
      {"bw_vse64_shared", test_bw_vse64_shared},
      {"compress_full", test_compress_full},
      {"fp_reduction_inf", test_fp_reduction_inf},
      {"reduction_contention", test_reduction_contention},
      {"store_index_matrix", test_store_index_matrix},
      {"poison_store_fault", test_poison_store_fault},
      {"segment_fault_partway", test_segment_fault_partway},
  };
  return registry;
}

}  // namespace tb

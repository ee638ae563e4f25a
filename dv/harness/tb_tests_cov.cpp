// ============================================================================
// tb_tests_cov.cpp
// Conversion, extension, special-operand and RAS register tests
// ============================================================================

#include <cstdio>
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
// Address map and encodings
// ----------------------------------------------------------------------------

constexpr uint64_t kData      = 0x80000000ull;
constexpr uint64_t kDataPhys  = 0x1280000000ull;
constexpr uint64_t kDataBytes = 16 * 1024;

// funct6 values
constexpr unsigned kVmv        = 0x17;
constexpr unsigned kVslide1    = 0x0f;
constexpr unsigned kVmvxs      = 0x10;
constexpr unsigned kVslidedown = 0x0f;
constexpr unsigned kVxunary0   = 0x12;
constexpr unsigned kVmunary0   = 0x14;
constexpr unsigned kVfunary0   = 0x12;
constexpr unsigned kVfunary1   = 0x13;
constexpr unsigned kVfmerge    = 0x17;
constexpr unsigned kVfmvsf     = 0x10;
constexpr unsigned kVfslide1up = 0x0e;
constexpr unsigned kVfslide1dn = 0x0f;
constexpr unsigned kVfdiv      = 0x20;
constexpr unsigned kVfrdiv     = 0x21;
constexpr unsigned kVfredusum  = 0x01;
constexpr unsigned kVfredosum  = 0x03;

// vs1 codes of VFUNARY0: every single-width, widening and narrowing convert
constexpr unsigned kConverts[] = {0,  1,  2,  3,  6,  7,  8,  9,  10, 11, 12,
                                  14, 15, 16, 17, 18, 19, 20, 21, 22, 23};

// vs1 codes of VFUNARY1: vfsqrt, vfrsqrt7, vfrec7, vfclass
constexpr unsigned kUnary1[] = {0, 4, 5, 16};

// vs1 codes of VXUNARY0: vzext and vsext by 8, 4 and 2
constexpr unsigned kExtends[] = {2, 3, 4, 5, 6, 7};

// vs1 codes of VMUNARY0: vmsbf, vmsof, vmsif, viota, vid
constexpr unsigned kMaskUnary[] = {1, 2, 3, 16, 17};

// ----------------------------------------------------------------------------
// Operand values
// ----------------------------------------------------------------------------

// Zeros, infinities, NaNs, subnormals, ties and the integer limits of the
// conversions
constexpr uint64_t kSpecial64[] = {
    0x0000000000000000ull, 0x8000000000000000ull, 0x7ff0000000000000ull,
    0xfff0000000000000ull, 0x7ff8000000000000ull, 0x7ff0000000000001ull,
    0x0000000000000001ull, 0x000fffffffffffffull, 0x0010000000000000ull,
    0x3ff0000000000000ull, 0xbff8000000000000ull, 0x4004000000000000ull,
    0x7fefffffffffffffull, 0x43e0000000000000ull, 0xc3e0000000000000ull,
    0x43f0000000000000ull, 0x41efffffffe00000ull, 0xc1e0000000200000ull,
    0x3fe0000000000000ull, 0xffffffffffffffffull, 0x7fffffffffffffffull,
    0x0000000100000001ull, 0x00000000ffffffffull, 0x0020000000000001ull,
    0x47efffffe0000000ull, 0x36a0000000000000ull, 0x3810000000000000ull};

constexpr uint32_t kSpecial32[] = {
    0x00000000u, 0x80000000u, 0x7f800000u, 0xff800000u, 0x7fc00000u, 0x7f800001u,
    0x00000001u, 0x007fffffu, 0x00800000u, 0x3f800000u, 0xbfc00000u, 0x40200000u,
    0x7f7fffffu, 0x4f000000u, 0xcf000000u, 0x4f800000u, 0x3f000000u, 0xffffffffu,
    0x7fffffffu, 0x01000001u, 0x0000ffffu, 0x477fff00u, 0xc7000080u, 0x33800000u};

template <typename T, size_t N>
T pick(Rng &rng, const T (&values)[N]) {
  return values[rng.below(N)];
}

uint64_t special_element(Rng &rng) {
  switch (rng.below(4)) {
    case 0: return pick(rng, kSpecial64);
    case 1: return rng.next();
    default: {
      uint64_t low  = pick(rng, kSpecial32);
      uint64_t high = pick(rng, kSpecial32);
      return (high << 32) | low;
    }
  }
}

// An f register for a .vf form. At SEW 32 one value in four is not
// NaN-boxed, which the unit must read as the canonical NaN.
uint64_t special_scalar(Rng &rng, unsigned sew) {
  if (sew == 64) return special_element(rng);
  uint64_t value = pick(rng, kSpecial32);
  return rng.chance(0.75) ? (0xffffffff00000000ull | value) : (special_element(rng) << 32) | value;
}

// ----------------------------------------------------------------------------
// Program helpers
// ----------------------------------------------------------------------------

// Every register through vmv.v.x and eight vslide1down.vx, one element each
void init_registers_special(Harness &h) {
  for (unsigned reg = 0; reg < 32; reg++) {
    h.program.push_back(
        {make(opv(kVmv, IVX, reg, 0, 10), 64, 0, 8, false, false, special_element(h.rng))});
    for (unsigned element = 0; element < 8; element++)
      h.program.push_back({make(opv(kVslide1, MVX, reg, reg, 10), 64, 0, 8, false, false,
                                special_element(h.rng))});
  }
}

// Every element of every register through vmv.x.s, then vslidedown.vi by one
void dump_registers_scalar(Harness &h) {
  for (unsigned reg = 0; reg < 32; reg++)
    for (unsigned element = 0; element < 8; element++) {
      h.program.push_back({make(opv(kVmvxs, MVV, 10, reg, 0), 64, 0, 8)});
      h.program.push_back({make(opv(kVslidedown, IVI, reg, reg, 1), 64, 0, 8)});
    }
}

struct Shape {
  unsigned sew;
  int      lmul;
};

Shape random_shape(Rng &rng) {
  for (;;) {
    unsigned sew  = 8u << rng.below(4);
    int      lmul = int(rng.range(0, 6)) - 3;
    if (lmul < 0 && sew > (64u >> -lmul)) continue;
    return {sew, lmul};
  }
}

// Destination and source registers close together half of the time, so
// the overlap rules of widening, narrowing and extending forms are met
void pick_registers(Rng &rng, unsigned &vd, unsigned &vs2) {
  vd  = unsigned(rng.below(32));
  vs2 = unsigned(rng.below(32));
  if (rng.chance(0.5)) vs2 = (vd + unsigned(rng.below(8))) % 32;
}

// A legal request, or an illegal one at the given rate. vstart is nonzero
// one time in twenty where the instruction allows it.
bool accept(Rng &rng, ncv::Request &r, double illegal_rate) {
  unsigned vlmax = ncv::vlmax(r.vtype);
  r.vl           = rng.chance(0.5) ? vlmax : rng.range(0, vlmax);
  if (rng.chance(0.05) && r.vl > 1) r.vstart = rng.below(r.vl);
  ncv::Decoded d = ncv::decode(r.insn, r.vtype, r.frm);
  if (d.legal && !d.modeled) return false;
  if (!d.legal && !rng.chance(illegal_rate)) return false;
  if (d.legal && d.requires_vstart0) r.vstart = 0;
  return true;
}

// One FP conversion, estimate, square root, class, divide, merge, scalar
// move, slide or reduction over the special values
ncv::Request random_fp_special(Rng &rng) {
  for (;;) {
    Shape    shape = random_shape(rng);
    unsigned vd    = 0;
    unsigned vs2   = 0;
    pick_registers(rng, vd, vs2);
    unsigned vs1 = unsigned(rng.below(32));
    bool     vm  = rng.chance(0.7);
    uint32_t insn = 0;
    switch (rng.below(10)) {
      case 0:
      case 1:
      case 2:
      case 3:
        insn = opv(kVfunary0, FVV, vd, vs2, pick(rng, kConverts), vm);
        break;
      case 4:
        insn = opv(kVfunary1, FVV, vd, vs2, pick(rng, kUnary1), vm);
        break;
      case 5: insn = opv(rng.chance(0.5) ? kVfdiv : kVfrdiv, FVF, vd, vs2, 0, vm); break;
      case 6: insn = opv(kVfdiv, FVV, vd, vs2, vs1, vm); break;
      case 7: insn = opv(kVfmerge, FVF, vd, vs2, 0, false); break;
      case 8: {
        static const unsigned kMoves[] = {kVfmvsf, kVfslide1up, kVfslide1dn};
        unsigned              funct6   = kMoves[rng.below(3)];
        insn = opv(funct6, FVF, vd, funct6 == kVfmvsf ? 0 : vs2, 0, funct6 == kVfmvsf || vm);
        break;
      }
      default: insn = opv(rng.chance(0.5) ? kVfredusum : kVfredosum, FVV, vd, vs2, vs1, vm); break;
    }
    ncv::Request r = make(insn, shape.sew, shape.lmul, 0, rng.chance(0.5), rng.chance(0.5),
                          special_scalar(rng, shape.sew));
    r.frm = unsigned(rng.below(5));
    if (accept(rng, r, 0.03)) return r;
  }
}

// One integer extension or mask-unary instruction
ncv::Request random_extend(Rng &rng) {
  for (;;) {
    Shape    shape = random_shape(rng);
    unsigned vd    = 0;
    unsigned vs2   = 0;
    pick_registers(rng, vd, vs2);
    bool     vm   = rng.chance(0.6);
    uint32_t insn = rng.chance(0.7) ? opv(kVxunary0, MVV, vd, vs2, pick(rng, kExtends), vm)
                                    : opv(kVmunary0, MVV, vd, vs2, pick(rng, kMaskUnary), vm);
    ncv::Request r = make(insn, shape.sew, shape.lmul, 0, rng.chance(0.5), rng.chance(0.5));
    if (accept(rng, r, 0.1)) return r;
  }
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

}  // namespace

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------

// Every FP conversion, vfsqrt, vfrsqrt7, vfrec7, vfclass, divide, vfmerge,
// FP scalar moves and slides, and ordered and unordered sums over zeros,
// infinities, NaNs, subnormals, ties and integer limits, in all five
// rounding modes. The model gives every result and flag.
bool test_fp_special(Harness &h) {
  h.pages.map(kData, kDataPhys, kDataBytes, PAGE_4K);
  init_registers_special(h);
  for (unsigned k = 0; k < 400; k++) h.program.push_back({random_fp_special(h.rng)});
  dump_registers_scalar(h);
  return finish(h);
}

// vzext and vsext by 2, 4 and 8 at every SEW and LMUL, with sources that
// overlap the destination, and vmsbf, vmsof, vmsif, viota and vid
bool test_int_extend(Harness &h) {
  h.pages.map(kData, kDataPhys, kDataBytes, PAGE_4K);
  init_registers_special(h);
  for (unsigned k = 0; k < 300; k++) h.program.push_back({random_extend(h.rng)});
  dump_registers_scalar(h);
  return finish(h);
}

// Register reads and writes that the other tests leave out: misaligned
// addresses, LOG_ADDR_HI, and a counter that saturates. A vse64.v answered
// with SLVERR above 4 GiB must log class WR_ERR with its physical address
// and leave the preset counter at 0xFFFF.
bool test_ras_log(Harness &h) {
  h.pages.map(kData, kDataPhys, kDataBytes, PAGE_4K);
  std::vector<uint8_t> data(kDataBytes);
  for (auto &byte : data) byte = uint8_t(h.rng.next());
  h.preload(kData, data);
  uint64_t offset = 32 * (8 + h.rng.below(64));
  uint64_t paddr  = kDataPhys + offset;
  h.phys.write_error_blocks[paddr] = 2;
  h.program.push_back({make(opv(kVmv, IVX, 8, 0, 10), 64, 0, 8, false, false, h.rng.next())});
  h.program.push_back({make(store(64, 8, 10), 64, 0, 4, false, false, kData + offset)});
  h.program.push_back({make(store(64, 8, 10), 64, 0, 8, false, false, kData + offset + 256)});

  h.reset(8, true);
  for (unsigned k = 0; k < 4; k++) h.step();

  // Misaligned accesses fail, read zero and change nothing
  bool     slverr = false;
  uint32_t value  = h.apb_read(NCV_RAS_LOG_ADDR_HI_OFFSET, &slverr);
  h.checker.expect(!slverr && value == 0, h.cycle(),
                   "LOG_ADDR_HI reads " + hex(value) + " after reset");
  value = h.apb_read(NCV_RAS_ID_OFFSET + 2, &slverr);
  h.checker.expect(slverr && value == 0, h.cycle(),
                   "misaligned read of ID gives " + hex(value) +
                       (slverr ? "" : " without PSLVERR"));
  h.apb_write(NCV_RAS_WDOG_LIMIT_OFFSET + 1, 0x40, &slverr);
  h.checker.expect(slverr, h.cycle(), "misaligned write of WDOG_LIMIT without PSLVERR");
  value = h.apb_read(NCV_RAS_WDOG_LIMIT_OFFSET, &slverr);
  h.checker.expect(!slverr && value == NCV_RAS_WDOG_LIMIT_RESET, h.cycle(),
                   "WDOG_LIMIT reads " + hex(value) + " after a misaligned write");

  // Preset the WR_ERR counter to its limit
  h.apb_write(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_WR_ERR), 0xffff, &slverr);
  value = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_WR_ERR), &slverr);
  h.checker.expect(!slverr && value == 0xffff, h.cycle(), "WR_ERR counter reads " + hex(value));

  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.run_until_done();
  if (h.checker.failed()) return false;
  h.final_checks();
  for (unsigned k = 0; k < 4; k++) h.step();

  value = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_WR_ERR), &slverr);
  h.checker.expect(value == 0xffff, h.cycle(), "saturated WR_ERR counter reads " + hex(value));
  uint32_t status = h.apb_read(NCV_RAS_LOG_STATUS_OFFSET, &slverr);
  uint32_t low    = h.apb_read(NCV_RAS_LOG_ADDR_LO_OFFSET, &slverr);
  uint32_t high   = h.apb_read(NCV_RAS_LOG_ADDR_HI_OFFSET, &slverr);
  std::printf("log status %08x address %06x%08x, write at %llx\n", status, high, low,
              (unsigned long long)paddr);
  h.checker.expect((status & NCV_RAS_LOG_VALID) != 0, h.cycle(), "no error logged");
  h.checker.expect(((status & NCV_RAS_LOG_CLASS_MASK) >> NCV_RAS_LOG_CLASS_SHIFT) ==
                       NCV_RAS_CLASS_WR_ERR,
                   h.cycle(), "logged class in LOG_STATUS " + hex(status));
  uint64_t logged = uint64_t(high) << 32 | low;
  h.checker.expect(logged == paddr, h.cycle(),
                   "logged address " + hex(logged) + ", expected " + hex(paddr));
  uint32_t irq = h.apb_read(NCV_RAS_IRQ_STATUS_OFFSET, &slverr);
  h.checker.expect((irq >> NCV_RAS_CLASS_WR_ERR) & 1, h.cycle(), "WR_ERR status bit clear");
  return !h.checker.failed();
}

}  // namespace tb

// ============================================================================
// tb_tests_perm.cpp
// Directed compress, FP reduction and read contention tests
// ============================================================================

#include <cstdio>
#include <vector>

#include "ncv_encode.h"
#include "tb_harness.h"
#include "tb_tests.h"

namespace tb {

using namespace ncv::enc;

namespace {

// ----------------------------------------------------------------------------
// Address map and encodings
// ----------------------------------------------------------------------------

constexpr uint64_t kInit      = 0x81000000ull;  // register images
constexpr uint64_t kInitBytes = 64 * 1024;
constexpr uint64_t kDump      = 0x90000000ull;  // results, one slot per case
constexpr uint64_t kDumpBytes = 256 * 1024;

// funct6 values
constexpr unsigned kVredsum    = 0x00;
constexpr unsigned kVfredusum  = 0x01;
constexpr unsigned kVfredosum  = 0x03;
constexpr unsigned kVfwredusum = 0x31;
constexpr unsigned kVfwredosum = 0x33;
constexpr unsigned kVcompress  = 0x17;
constexpr unsigned kVmv        = 0x17;
constexpr unsigned kVadd       = 0x00;
constexpr unsigned kVfadd      = 0x00;
constexpr unsigned kVmul       = 0x25;

void perm_map(Harness &h) {
  h.pages.map(kInit, kInit, kInitBytes, PAGE_4K);
  h.pages.map(kDump, kDump, kDumpBytes, PAGE_4K);
}

// Loads a group of 1, 2, 4 or 8 registers from bytes placed at address
void load_group(Harness &h, unsigned reg, unsigned regs, uint64_t address,
                const std::vector<uint8_t> &bytes) {
  h.preload(address, bytes);
  h.program.push_back({make(load_whole(8, reg, 10, regs), 64, 0, 0, false, false, address)});
}

void random_registers(Harness &h) {
  std::vector<uint8_t> image(32 * 64);
  for (auto &byte : image) byte = uint8_t(h.rng.next());
  for (unsigned reg = 0; reg < 32; reg += 8)
    load_group(h, reg, 8, kInit + reg * 64,
               std::vector<uint8_t>(image.begin() + reg * 64, image.begin() + (reg + 8) * 64));
}

void dump_registers(Harness &h, uint64_t address) {
  for (unsigned reg = 0; reg < 32; reg += 8)
    h.program.push_back({make(store_whole(reg, 10, 8), 64, 0, 0, false, false,
                              address + reg * 64)});
}

void put32(std::vector<uint8_t> &bytes, unsigned index, uint32_t value) {
  for (unsigned b = 0; b < 4; b++) bytes[4 * index + b] = uint8_t(value >> (8 * b));
}

void put64(std::vector<uint8_t> &bytes, unsigned index, uint64_t value) {
  for (unsigned b = 0; b < 8; b++) bytes[8 * index + b] = uint8_t(value >> (8 * b));
}

// ----------------------------------------------------------------------------
// FP reduction operands
// ----------------------------------------------------------------------------

constexpr uint64_t kPosInf64 = 0x7ff0000000000000ull;
constexpr uint64_t kNegInf64 = 0xfff0000000000000ull;
constexpr uint32_t kPosInf32 = 0x7f800000u;
constexpr uint32_t kNegInf32 = 0xff800000u;

// Finite values small enough that no partial sum overflows
uint64_t small64(Rng &rng) { return 0x3fe0000000000000ull | (rng.next() >> 12); }
uint32_t small32(Rng &rng) { return 0x3f000000u | uint32_t(rng.next() >> 41); }

}  // namespace

// ----------------------------------------------------------------------------
// vcompress.vm that fills its whole destination group
// ----------------------------------------------------------------------------

// At vl = VLMAX with every mask bit set, the last element packed completes
// the last beat of the group, so the unit finishes without a tail beat.
// Every SEW and LMUL is run this way and once more with one mask bit
// cleared, which leaves a tail beat. Each destination group is stored and
// compared with the model.
bool test_compress_full(Harness &h) {
  perm_map(h);
  random_registers(h);

  // v1 all ones, v2 all ones but one random bit
  h.program.push_back({make(opv(kVmv, IVX, 1, 0, 10), 64, 0, 8, false, false, ~0ull)});
  std::vector<uint8_t> partial(64, 0xff);
  unsigned             cleared = unsigned(h.rng.below(512));
  partial[cleared / 8] &= uint8_t(~(1u << (cleared % 8)));
  load_group(h, 2, 1, kInit + 0x8000, partial);

  unsigned slot = 0;
  for (unsigned sew = 8; sew <= 64; sew *= 2)
    for (int lmul = -3; lmul <= 3; lmul++) {
      if (lmul < 0 && sew > (64u >> -lmul)) continue;
      for (unsigned mask : {1u, 2u}) {
        ncv::Request r = make(opv(kVcompress, MVV, 16, 8, mask), sew, lmul, 0, h.rng.chance(0.5),
                              h.rng.chance(0.5));
        r.vl           = ncv::vlmax(r.vtype);
        h.program.push_back({r});
        h.program.push_back({make(store_whole(16, 10, 8), 64, 0, 0, false, false,
                                  kDump + 512 * slot++)});
      }
    }
  dump_registers(h, kDump + 512 * slot);
  return finish(h);
}

// ----------------------------------------------------------------------------
// FP sums of opposite infinities
// ----------------------------------------------------------------------------

// Ordered and unordered sums, single-width at SEW 32 and 64 and widening
// from SEW 32, over a +inf and a -inf among small finite values, one of
// them in vs1[0] in half of the cases. Whatever the order of the adds, the
// two infinities meet in one add, which is invalid and gives the canonical
// NaN. A third case masks the -inf off and sums to +inf without a flag. The
// model gives every result and flag.
bool test_fp_reduction_inf(Harness &h) {
  perm_map(h);
  random_registers(h);

  struct Form {
    unsigned funct6;
    unsigned sew;
  };
  const Form forms[] = {{kVfredusum, 32},  {kVfredosum, 32},  {kVfredusum, 64},
                        {kVfredosum, 64},  {kVfwredusum, 32}, {kVfwredosum, 32}};

  unsigned slot = 0;
  for (const Form &form : forms)
    for (unsigned variant = 0; variant < 3; variant++) {
      unsigned elements = 512 / form.sew;
      unsigned plus     = unsigned(h.rng.below(elements));
      unsigned minus    = (plus + 1 + unsigned(h.rng.below(elements - 1))) % elements;
      bool     init_inf = variant == 1;
      bool     masked   = variant == 2;

      // vs2 in v8, vs1 in v9 at the accumulator width, mask in v0
      std::vector<uint8_t> source(64);
      std::vector<uint8_t> init(64);
      std::vector<uint8_t> mask(64, 0xff);
      for (unsigned k = 0; k < elements; k++) {
        if (form.sew == 64) put64(source, k, small64(h.rng));
        else put32(source, k, small32(h.rng));
      }
      bool wide = form.sew == 64 || form.funct6 == kVfwredusum || form.funct6 == kVfwredosum;
      for (unsigned k = 0; k < 512 / (wide ? 64 : 32); k++) {
        if (wide) put64(init, k, small64(h.rng));
        else put32(init, k, small32(h.rng));
      }
      if (form.sew == 64) put64(source, plus, kPosInf64);
      else put32(source, plus, kPosInf32);
      if (init_inf) {
        if (wide) put64(init, 0, kNegInf64);
        else put32(init, 0, kNegInf32);
      } else if (form.sew == 64) {
        put64(source, minus, kNegInf64);
      } else {
        put32(source, minus, kNegInf32);
      }
      if (masked) mask[minus / 8] &= uint8_t(~(1u << (minus % 8)));

      uint64_t base = kInit + 0x9000 + 192 * slot;
      load_group(h, 8, 1, base, source);
      load_group(h, 9, 1, base + 64, init);
      load_group(h, 0, 1, base + 128, mask);

      ncv::Request r = make(opv(form.funct6, FVV, 16, 8, 9, !masked), form.sew, 0, elements,
                            h.rng.chance(0.5), h.rng.chance(0.5));
      r.frm          = unsigned(h.rng.below(5));
      h.program.push_back({r});
      h.program.push_back({make(store_whole(16, 10, 1), 64, 0, 0, false, false,
                                kDump + 64 * slot++)});
    }
  dump_registers(h, kDump + 64 * slot);
  return finish(h);
}

// ----------------------------------------------------------------------------
// Reduction whose old destination is read under bank contention
// ----------------------------------------------------------------------------

// Each round reads one register (the hammered register) from the ALU,
// multiply and FP pipes and the store-data port, both sources of every
// operation on the same register, so that many read ports wait on its two
// banks. A short integer reduction at SEW 64 and LMUL 1 then writes the
// hammered register and reads its old value through those banks. The
// rounds place two to five operations of each pipe ahead of the reduction.
// With fewer the banks are not busy enough, and with more the ROB fills and
// the reduction is dispatched only after they have read. In some rounds the
// reduction finishes its fold before both old beats are granted, so its
// write-back waits for them, which only the coverage report shows. The
// reduction results and every register are stored and compared with the
// model.
bool test_reduction_contention(Harness &h) {
  perm_map(h);
  random_registers(h);

  const unsigned kHammered[] = {8, 9, 10, 11, 12, 13, 14, 15};
  unsigned       slot        = 0;
  for (unsigned round = 0; round < 96; round++) {
    unsigned reg = kHammered[round % 8];
    for (unsigned k = 0; k < 2 + round % 4; k++) {
      h.program.push_back({make(opv(kVadd, IVV, 20, reg, reg), 64, 0, 8)});
      h.program.push_back({make(opv(kVmul, MVV, 21, reg, reg), 64, 0, 8)});
      h.program.push_back({make(opv(kVfadd, FVV, 22, reg, reg), 64, 0, 8)});
      if (k % 2 == 0)
        h.program.push_back({make(store(64, reg, 10), 64, 0, 8, false, false,
                                  kDump + 64 * slot++)});
    }
    h.program.push_back({make(opv(kVredsum, MVV, reg, 2, 3), 64, 0, 8)});
    h.program.push_back({make(store(64, reg, 10), 64, 0, 8, false, false, kDump + 64 * slot++)});
  }
  dump_registers(h, kDump + 64 * slot);
  return finish(h);
}

}  // namespace tb

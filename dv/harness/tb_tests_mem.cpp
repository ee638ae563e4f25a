// ============================================================================
// tb_tests_mem.cpp
// Load and store form, fault and traffic tests
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <iterator>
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
// Address map
// ----------------------------------------------------------------------------

constexpr uint64_t kData       = 0x80000000ull;   // 64 KiB of operands, 4 KiB pages
constexpr uint64_t kDataPhys   = 0x1280000000ull;
constexpr uint64_t kDataBytes  = 64 * 1024;
constexpr uint64_t kInit       = 0x81000000ull;   // register images
constexpr uint64_t kMaskTable  = 0x81002000ull;   // random mask bytes, never stored to
constexpr uint64_t kIndexTable = 0x81004000ull;   // index vectors and masks of the fault cases
constexpr uint64_t kCaseMasks  = 0x81006000ull;
constexpr uint64_t kHuge       = 0x100000000ull;  // 32 KiB used of one 1 GiB page
constexpr uint64_t kHugePhys   = 0x8000000000ull;
constexpr uint64_t kDump       = 0x98000000ull;   // register dumps after each load
constexpr uint64_t kDumpBytes  = 1ull << 20;
constexpr uint64_t kCases      = 0xd0000000ull;   // 32 KiB per fault case
constexpr uint64_t kCaseBytes  = 0x8000;
constexpr uint64_t kCasesPhys  = 0x2000000000ull;

// The data pages sit on physical pages in shuffled order, with a gap after
// each, so that a page-crossing element needs both of its translations
void memory_map(Harness &h) {
  unsigned              pages = unsigned(kDataBytes / 4096);
  std::vector<uint64_t> frames(pages);
  for (unsigned k = 0; k < pages; k++) frames[k] = kDataPhys + 4096ull * 2 * k;
  for (unsigned k = pages; k > 1; k--) std::swap(frames[k - 1], frames[h.rng.below(k)]);
  for (unsigned k = 0; k < pages; k++) h.pages.map(kData + 4096ull * k, frames[k], 4096, PAGE_4K);
  h.pages.map(kInit, kInit, 0x8000, PAGE_4K);
  h.pages.map(kDump, kDump, kDumpBytes, PAGE_4K);
  h.pages.map(kHuge, kHugePhys, 1ull << 30, PAGE_1G);
}

// Maps count regions of 32 KiB from kCases onto shuffled physical pages
void map_cases(Harness &h, unsigned count) {
  unsigned              pages = count * unsigned(kCaseBytes / 4096);
  std::vector<uint64_t> frames(pages);
  for (unsigned k = 0; k < pages; k++) frames[k] = kCasesPhys + 4096ull * 2 * k;
  for (unsigned k = pages; k > 1; k--) std::swap(frames[k - 1], frames[h.rng.below(k)]);
  for (unsigned k = 0; k < pages; k++) h.pages.map(kCases + 4096ull * k, frames[k], 4096, PAGE_4K);
}

// Physical address of a mapped virtual address, whatever the page's faults
uint64_t physical(Harness &h, uint64_t vaddr) {
  uint64_t         base  = 0;
  const PageEntry *entry = h.pages.lookup(vaddr, &base);
  return entry ? (entry->ppn << 12) + (vaddr - base) : 0;
}

std::vector<uint8_t> random_bytes(Harness &h, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (auto &byte : bytes) byte = uint8_t(h.rng.next());
  return bytes;
}

void fill_memory(Harness &h) {
  h.preload(kData, random_bytes(h, kDataBytes));
  h.preload(kHuge, random_bytes(h, kDataBytes / 2));
  h.preload(kMaskTable, random_bytes(h, 4096));
}

void init_registers(Harness &h) {
  h.preload(kInit, random_bytes(h, 32 * 64));
  for (unsigned reg = 0; reg < 32; reg += 8)
    h.program.push_back({make(load_whole(64, reg, 10, 8), 64, 0, 0, false, false,
                              kInit + reg * 64)});
}

// Stores registers one at a time to the next free slot of the dump area, so
// every load's destination group is compared with the model's through memory
struct DumpArea {
  uint64_t next = kDump;

  void registers(Harness &h, unsigned first, unsigned count) {
    for (unsigned reg = first; reg < first + count; reg++) {
      h.checker.expect(next < kDump + kDumpBytes, 0, "register dump area exhausted");
      if (h.verbose)
        std::printf("program %zu: dump of v%u to %llx\n", h.program.size(), reg,
                    (unsigned long long)next);
      h.program.push_back({make(store_whole(reg, 10, 1), 64, 0, 0, false, false, next)});
      next += 64;
    }
  }
};

bool finish_forms(Harness &h, const std::vector<std::string> &forms) {
  bool passed = finish(h);
  h.expect_forms_executed(forms);
  return passed && !h.checker.failed();
}

// Expected trap or trim of one program index, from the way the case was
// built, checked against the traps the host took
struct ExpectedTrap {
  size_t      prog   = 0;
  unsigned    cause  = 0;  // 0 for a trimmed vl, ~0u for neither
  uint64_t    value  = 0;  // vstart of the trap or the trimmed vl
  std::string name;
};

constexpr unsigned kNoTrap = ~0u;

void check_traps(Harness &h, const std::vector<ExpectedTrap> &expected) {
  for (const ExpectedTrap &e : expected) {
    const Harness::Trap *seen = nullptr;
    for (const Harness::Trap &trap : h.traps)
      if (trap.prog == e.prog) seen = &trap;
    std::string what = e.name + " (program index " + std::to_string(e.prog) + "): ";
    if (e.cause == kNoTrap) {
      h.checker.expect(!seen, h.cycle(),
                       what + "trapped or trimmed, expected neither (cause " +
                           std::to_string(seen ? seen->cause : 0) + ")");
      continue;
    }
    std::string wanted = e.cause ? "trap with cause " + std::to_string(e.cause) + " at element " +
                                       std::to_string(e.value)
                                 : "vl trimmed to " + std::to_string(e.value);
    h.checker.expect(seen && seen->cause == e.cause && seen->vstart == e.value, h.cycle(),
                     what + "expected " + wanted +
                         (seen ? ", took cause " + std::to_string(seen->cause) + " value " +
                                     std::to_string(seen->vstart)
                               : ", took none"));
  }
}

// ----------------------------------------------------------------------------
// Access generator
// ----------------------------------------------------------------------------

struct MemForm {
  bool     store = false;
  Mop      mop   = UNIT;
  unsigned eew   = 64;  // data EEW, or index EEW of an indexed form
  unsigned nf    = 1;
  unsigned lumop = 0;   // whole-register, mask or fault-only-first variant
};

bool is_indexed(Mop mop) { return mop == INDEX_ORD || mop == INDEX_UNORD; }

// A SEW that makes the form legal at the LMUL, -1 when none does
int pick_sew(Rng &rng, const MemForm &form, int lmul) {
  std::vector<unsigned> choices;
  for (unsigned sew = 8; sew <= 64; sew *= 2) {
    int emul = lmul + int(__builtin_ctz(form.eew)) - int(__builtin_ctz(sew));
    int data = is_indexed(form.mop) ? lmul : emul;
    if (lmul < 0 && sew > (64u >> -lmul)) continue;
    if (emul < -3 || emul > 3) continue;
    if (int(form.nf) * (1 << std::max(data, 0)) > 8) continue;
    choices.push_back(sew);
  }
  return choices.empty() ? -1 : int(choices[rng.below(choices.size())]);
}

// Zero, unit, negative, odd and page-crossing strides, every element within
// 24 KiB of the base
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
  while (vl > 1 && uint64_t(stride < 0 ? -stride : stride) * (vl - 1) > 0x6000) stride /= 2;
  return stride;
}

struct Shape {
  unsigned sew    = 64;
  int      lmul   = 0;
  bool     masked = false;
  bool     vta    = false;
  bool     vma    = false;
};

// Appends one access with the mask reload, index clamp and destination dump
// it needs. The mask comes from a random table, index values are clamped
// below 16 KiB, and v0 is kept out of every group so that it stays the mask.
// Returns false when no register choice makes the access legal.
bool push_form(Harness &h, DumpArea &dump, const MemForm &form, const Shape &shape) {
  Rng &rng = h.rng;
  bool indexed = is_indexed(form.mop);
  for (unsigned attempt = 0; attempt < 400; attempt++) {
    unsigned reg   = unsigned(rng.range(1, 31));
    unsigned index = unsigned(rng.range(1, 31));
    bool     vm    = !shape.masked || form.lumop == kLumopWhole || form.lumop == kLumopMask;
    uint32_t insn  = 0;
    if (form.lumop == kLumopWhole) {
      reg &= ~(form.nf - 1);
      if (reg == 0) continue;
      insn = form.store ? store_whole(reg, 10, form.nf) : load_whole(form.eew, reg, 10, form.nf);
    } else if (form.lumop != 0) {
      insn = form.store ? store(8, reg, 10, UNIT, form.lumop) : load(form.eew, reg, 10, UNIT,
                                                                    form.lumop, vm, form.nf);
    } else {
      unsigned field = indexed ? index : form.mop == STRIDED ? 11 : 0;
      insn = form.store ? store(form.eew, reg, 10, form.mop, field, vm, form.nf)
                        : load(form.eew, reg, 10, form.mop, field, vm, form.nf);
    }
    ncv::Request r = make(insn, shape.sew, shape.lmul, 0, shape.vta, shape.vma);
    ncv::Decoded d = ncv::decode(r.insn, r.vtype);
    if (!d.legal) continue;
    const ncv::Operand &data = form.store ? d.src3 : d.dst;
    if (indexed && d.src2.reg == 0) continue;

    // vl below VLMAX most of the time, so tails are written
    unsigned vlmax = ncv::vlmax(r.vtype);
    r.vl           = rng.chance(0.2) ? vlmax : rng.range(1, vlmax);
    if (form.lumop == kLumopMask) r.vl = rng.range(1, vlmax);
    if (rng.chance(0.1) && r.vl > 1 && form.lumop != kLumopWhole) r.vstart = rng.below(r.vl);
    unsigned segment = d.nf * data.eew / 8;
    r.rs2            = form.mop == STRIDED ? uint64_t(pick_stride(rng, segment, r.vl)) : 0;

    // Base in the 4 KiB pages or the 1 GiB page, misaligned one time in four
    uint64_t region = rng.chance(0.25) ? kHuge : kData;
    r.rs1           = region + 0x7000 + rng.below(0x2000);
    uint64_t align  = std::max(1u, data.eew / 8);
    if (rng.chance(0.75)) r.rs1 &= ~(align - 1);

    if (!vm)
      h.program.push_back({make(load(8, 0, 10, UNIT, kLumopMask), 8, 3, 512, false, false,
                                kMaskTable + 64 * rng.below(63))});
    if (indexed) {
      uint64_t     clamp = d.src2.eew == 8 ? 0xff : 0x3ff8;
      ncv::Request masking = make(opv(0x09, IVX, d.src2.reg, d.src2.reg, 12), d.src2.eew,
                                  d.src2.emul, 0, false, false, clamp);
      masking.vl = ncv::vlmax(masking.vtype);
      h.program.push_back({masking});
    }
    if (h.verbose)
      std::printf("program %zu: %s insn %08x base %llx stride %lld vl %llu vstart %llu vtype %llx\n",
                  h.program.size(), d.name.c_str(), r.insn, (unsigned long long)r.rs1,
                  (long long)r.rs2, (unsigned long long)r.vl, (unsigned long long)r.vstart,
                  (unsigned long long)r.vtype.raw);
    h.program.push_back({r});
    if (!form.store) dump.registers(h, d.dst.reg, d.dst.regs * d.nf);
    return true;
  }
  return false;
}

// Both policy pairs of one matrix point, masked: (vta, vma) is (0, 0) or
// (0, 1) for the first and (1, 1) or (1, 0) for the second, alternating
// over the points so each of the four pairs is drawn
unsigned push_policies(Harness &h, DumpArea &dump, const MemForm &form, int lmul,
                       unsigned point) {
  unsigned pushed = 0;
  for (unsigned pass = 0; pass < 2; pass++) {
    int sew = pick_sew(h.rng, form, lmul);
    if (sew < 0) return pushed;
    Shape shape;
    shape.sew    = unsigned(sew);
    shape.lmul   = lmul;
    shape.masked = true;
    shape.vta    = pass == 1;
    shape.vma    = (pass == 1) != bool(point & 1);
    pushed += push_form(h, dump, form, shape);
  }
  return pushed;
}

void matrix_setup(Harness &h) {
  memory_map(h);
  fill_memory(h);
  init_registers(h);
  h.max_cycles = 2000000;
}

}  // namespace

// ----------------------------------------------------------------------------
// Form matrices
// ----------------------------------------------------------------------------

// Strided loads and stores at every EEW and every LMUL, masked, under every
// tail and mask policy
bool test_mem_matrix_strided(Harness &h) {
  matrix_setup(h);
  DumpArea dump;
  unsigned count = 0;
  unsigned point = 0;
  for (unsigned eew = 8; eew <= 64; eew *= 2)
    for (int lmul = -3; lmul <= 3; lmul++)
      for (bool is_store : {false, true}) {
        MemForm form{is_store, STRIDED, eew, 1, 0};
        count += push_policies(h, dump, form, lmul, point++);
      }
  std::printf("%u strided accesses\n", count);
  return finish_forms(h, {"strided load", "strided store"});
}

// Ordered and unordered gathers and scatters at every index EEW and every
// LMUL, masked, under every tail and mask policy
bool test_mem_matrix_indexed(Harness &h) {
  matrix_setup(h);
  DumpArea dump;
  unsigned count = 0;
  unsigned point = 0;
  for (unsigned eew = 8; eew <= 64; eew *= 2)
    for (int lmul = -3; lmul <= 3; lmul++)
      for (Mop mop : {INDEX_ORD, INDEX_UNORD})
        for (bool is_store : {false, true}) {
          MemForm form{is_store, mop, eew, 1, 0};
          count += push_policies(h, dump, form, lmul, point++);
        }
  std::printf("%u indexed accesses\n", count);
  return finish_forms(h, {"ordered indexed load", "ordered indexed store",
                          "unordered indexed load", "unordered indexed store"});
}

namespace {

// Segment accesses of one addressing mode at every EEW and every LMUL, with
// the largest legal field count drawn at random, masked, under every tail
// and mask policy
unsigned push_segments(Harness &h, DumpArea &dump, Mop mop, unsigned &point) {
  unsigned count = 0;
  for (unsigned eew = 8; eew <= 64; eew *= 2)
    for (int lmul = -3; lmul <= 3; lmul++)
      for (bool is_store : {false, true}) {
        unsigned pushed = 0;
        for (unsigned attempt = 0; attempt < 8 && !pushed; attempt++) {
          MemForm form{is_store, mop, eew, unsigned(h.rng.range(2, 8)), 0};
          pushed = push_policies(h, dump, form, lmul, point);
        }
        point++;
        count += pushed;
      }
  return count;
}

}  // namespace

bool test_mem_matrix_segment(Harness &h) {
  matrix_setup(h);
  DumpArea dump;
  unsigned point = 0;
  unsigned count = push_segments(h, dump, UNIT, point);
  count += push_segments(h, dump, STRIDED, point);
  std::printf("%u unit-stride and strided segment accesses\n", count);
  return finish_forms(h, {"unit-stride segment load", "unit-stride segment store",
                          "strided segment load", "strided segment store"});
}

bool test_mem_matrix_segment_indexed(Harness &h) {
  matrix_setup(h);
  DumpArea dump;
  unsigned point = 0;
  unsigned count = push_segments(h, dump, INDEX_ORD, point);
  count += push_segments(h, dump, INDEX_UNORD, point);
  std::printf("%u indexed segment accesses\n", count);
  return finish_forms(h, {"ordered indexed segment load", "ordered indexed segment store",
                          "unordered indexed segment load", "unordered indexed segment store"});
}

namespace {

// ----------------------------------------------------------------------------
// Every form under heavy backpressure
// ----------------------------------------------------------------------------

// The form of kEveryForm at position pick, with a random EEW and field count
MemForm form_of(Rng &rng, unsigned pick) {
  static const Mop kMops[] = {UNIT, STRIDED, INDEX_ORD, INDEX_UNORD};
  MemForm form;
  form.store = pick % 2 == 1;
  form.eew   = 8u << rng.below(4);
  if (pick < 16) {
    form.mop = kMops[(pick / 2) % 4];
    form.nf  = pick >= 8 ? unsigned(rng.range(2, 8)) : 1;
  } else if (pick < 18) {
    form.lumop = kLumopWhole;
    form.nf    = 1u << rng.below(4);
    if (form.store) form.eew = 8;
  } else if (pick < 20) {
    form.lumop = kLumopMask;
    form.eew   = 8;
  } else {
    form.store = false;
    form.lumop = kLumopFirst;
    form.nf    = pick == 21 ? unsigned(rng.range(2, 8)) : 1;
  }
  return form;
}

// Appends one access of the form at a random legal shape
void push_random_form(Harness &h, DumpArea &dump, unsigned pick) {
  for (unsigned attempt = 0; attempt < 50; attempt++) {
    MemForm form = form_of(h.rng, pick);
    Shape   shape;
    shape.lmul = int(h.rng.range(0, 6)) - 3;
    int sew    = pick_sew(h.rng, form, shape.lmul);
    if (sew < 0) continue;
    shape.sew    = unsigned(sew);
    shape.masked = h.rng.chance(0.4);
    shape.vta    = h.rng.chance(0.5);
    shape.vma    = h.rng.chance(0.5);
    if (push_form(h, dump, form, shape)) return;
  }
  h.checker.fail(0, "no legal access drawn for " + kEveryForm[pick]);
}

}  // namespace

// Ready on AR, AW and W one cycle in four, long gaps on R and B, latency up
// to 300 cycles with reordering, and a slow MMU. Two page faults and two
// read errors in the data pages make some loads trap and restart.
bool test_mem_backpressure(Harness &h) {
  matrix_setup(h);
  h.axi.ar_ready       = 0.25;
  h.axi.aw_ready       = 0.25;
  h.axi.w_ready        = 0.25;
  h.axi.r_gap          = 0.6;
  h.axi.b_gap          = 0.6;
  h.axi.min_latency    = 1;
  h.axi.max_latency    = 300;
  h.mmu.req_ready      = 0.3;
  h.mmu.max_latency    = 80;
  h.mmu.flush_rate     = 0.002;
  h.host.cmpl_ready    = 0.5;
  h.host.dispatch_gap  = 0.5;
  h.stall_cycles       = 60000;
  for (unsigned k = 0; k < 2; k++) {
    h.pages.set_fault(kData + 0x5000 + 4096 * h.rng.below(8), 1 + unsigned(h.rng.below(2)));
    uint64_t block = physical(h, kData + 0x7000 + 32 * h.rng.below(256)) & ~31ull;
    h.phys.read_error_blocks[block] = 2 + unsigned(k);
  }
  DumpArea dump;
  for (unsigned k = 0; k < 132; k++) {
    if (h.rng.chance(0.15))
      h.program.push_back({make(opv(0x00, IVV, unsigned(h.rng.range(1, 31)), 0, 0), 8, 0,
                                h.rng.range(0, 64))});
    push_random_form(h, dump, k % unsigned(kEveryForm.size()));
  }
  return finish_forms(h, kEveryForm);
}

namespace {

// ----------------------------------------------------------------------------
// Faults on the remaining forms
// ----------------------------------------------------------------------------

enum class FaultKind { Page, Access, SlvErr, DecErr };

const char *const kKindNames[] = {"page fault", "access fault", "SLVERR", "DECERR"};

enum FaultForm : unsigned {
  kOrderedGather,
  kUnorderedScatter,
  kStridedSegmentLoad,
  kStridedSegmentStore,
  kIndexedSegmentLoad,
  kIndexedSegmentStore,
  kStraddleLoad,
  kStraddleStore,
  kSegmentFieldLoad,
  kSegmentFieldStore,
  kMaskedLoad,
  kMaskedStore,
  kFaultForms,
};

const char *const kFaultFormNames[] = {
    "ordered gather",           "unordered scatter",        "strided segment load",
    "strided segment store",    "indexed segment load",     "indexed segment store",
    "page-straddling vle32",    "page-straddling vse32",    "vlseg3e64 later field",
    "vsseg3e64 later field",    "strided load, masked off", "strided store, masked off",
};

struct FaultCase {
  unsigned  form    = 0;
  FaultKind kind    = FaultKind::Page;
  unsigned  element = 0;
  size_t    prog    = 0;
  uint64_t  address = 0;  // first faulting byte
  bool      store   = false;
  bool      active  = true;
  std::string name() const {
    return std::string(kFaultFormNames[form]) + ", " + kKindNames[unsigned(kind)] +
           " at element " + std::to_string(element);
  }
};

// Index vector of eight elements at 64 bits, element e at page e of the case
void push_index(Harness &h, unsigned number, const std::vector<uint64_t> &offsets) {
  std::vector<uint8_t> table(64);
  for (unsigned e = 0; e < 8; e++)
    for (unsigned b = 0; b < 8; b++) table[8 * e + b] = uint8_t(offsets[e] >> (8 * b));
  h.preload(kIndexTable + 64 * number, table);
  h.program.push_back({make(load(64, 16, 10), 64, 0, 8, false, false, kIndexTable + 64 * number)});
}

// Appends the access of one case in region number, with the faulting
// element or field alone on its page or 32-byte block
void push_fault_case(Harness &h, DumpArea &dump, FaultCase &c, unsigned number) {
  uint64_t region = kCases + number * kCaseBytes;
  unsigned e      = c.element;
  c.store         = c.form % 2 == 1;
  ncv::Request r;
  switch (c.form) {
    case kOrderedGather:
    case kUnorderedScatter: {
      std::vector<uint64_t> offsets(8);
      for (unsigned k = 0; k < 8; k++) offsets[k] = 4096 * k + 32 * h.rng.below(100);
      push_index(h, number, offsets);
      uint64_t base = region + 8 * h.rng.below(4);
      r = make(c.store ? store(64, 8, 10, INDEX_UNORD, 16) : load(64, 8, 10, INDEX_ORD, 16), 64, 0,
               8, true, true, base);
      c.address = base + offsets[e];
      break;
    }
    case kStridedSegmentLoad:
    case kStridedSegmentStore: {
      // vlsseg2e32 with each segment across a block boundary: field 1 of
      // segment e opens the block that faults
      uint64_t stride = 4096 + 64;
      uint64_t base   = region + 28;
      r = make(c.store ? store(32, 8, 10, STRIDED, 11, true, 2) : load(32, 8, 10, STRIDED, 11, true, 2),
               32, 0, 16, false, true, base, stride);
      r.vl      = 8;
      c.address = base + e * stride + 4;
      break;
    }
    case kIndexedSegmentLoad:
    case kIndexedSegmentStore: {
      // Two 64-bit fields, field 1 of segment e opening a block
      std::vector<uint64_t> offsets(8);
      for (unsigned k = 0; k < 8; k++) offsets[k] = 4096 * k + 32 * h.rng.below(100) + 24;
      push_index(h, number, offsets);
      r = make(c.store ? store(64, 8, 10, INDEX_ORD, 16, true, 2)
                       : load(64, 8, 10, INDEX_UNORD, 16, true, 2),
               64, 0, 8, true, false, region);
      c.address = region + offsets[e] + 8;
      break;
    }
    case kStraddleLoad:
    case kStraddleStore: {
      // Element e holds the last two bytes of page 0 and the first two of
      // page 1
      uint64_t base = region + 4096 - 4 * e - 2;
      r = make(c.store ? store(32, 8, 10) : load(32, 8, 10), 32, 0, 16, true, true, base);
      c.address = region + 4096;
      break;
    }
    case kSegmentFieldLoad:
    case kSegmentFieldStore: {
      // Field 0 of segment e on page 0, fields 1 and 2 on page 1
      uint64_t base = region + 4096 - 24 * e - 8;
      r = make(c.store ? store(64, 8, 10, UNIT, 0, true, 3) : load(64, 8, 10, UNIT, 0, true, 3), 64,
               0, 8, false, false, base);
      c.address = region + 4096;
      break;
    }
    default: {
      // Every element active except the faulting one
      c.active = false;
      h.preload(kCaseMasks + number, {uint8_t(~(1u << e))});
      h.program.push_back({make(load(8, 0, 10, UNIT, kLumopMask), 8, 0, 8, false, false,
                                kCaseMasks + number)});
      uint64_t stride = 4096 + 64;
      uint64_t base   = region + 8 * h.rng.below(4);
      r = make(c.store ? store(64, 8, 10, STRIDED, 11, false) : load(64, 8, 10, STRIDED, 11, false),
               64, 0, 8, h.rng.chance(0.5), h.rng.chance(0.5), base, stride);
      c.address = base + e * stride;
      break;
    }
  }
  c.prog = h.program.size();
  h.program.push_back({r});
  if (!c.store) {
    ncv::Decoded d = ncv::decode(r.insn, r.vtype);
    dump.registers(h, d.dst.reg, d.dst.regs * d.nf);
  }
}

void inject_fault(Harness &h, const FaultCase &c) {
  switch (c.kind) {
    case FaultKind::Page: h.pages.set_fault(c.address, 1); break;
    case FaultKind::Access: h.pages.set_fault(c.address, 2); break;
    default: {
      uint64_t block = physical(h, c.address) & ~31ull;
      unsigned resp  = c.kind == FaultKind::SlvErr ? 2 : 3;
      if (c.store) h.phys.write_error_blocks[block] = resp;
      else h.phys.read_error_blocks[block] = resp;
      break;
    }
  }
}

unsigned expected_cause(const FaultCase &c) {
  if (!c.active) return kNoTrap;
  switch (c.kind) {
    case FaultKind::Page: return c.store ? 15 : 13;
    case FaultKind::Access: return c.store ? 7 : 5;
    default: return c.store ? kNoTrap : 5;
  }
}

}  // namespace

// Page faults, access faults, SLVERR and DECERR at element 0 and at a later
// element of the forms that mem_faults leaves out. The case regions sit on
// shuffled physical pages. The host restarts every trap from vstart, and
// the memory after the run must equal a run of the same program without
// faults.
bool test_mem_faults_forms(Harness &h) {
  std::vector<FaultCase> cases;
  for (unsigned form = 0; form < kFaultForms; form++)
    for (unsigned kind = 0; kind < 4; kind++)
      for (unsigned later = 0; later < 2; later++) {
        FaultCase c;
        c.form    = form;
        c.kind    = FaultKind(kind);
        c.element = later ? unsigned(h.rng.range(1, 7)) : 0;
        cases.push_back(c);
      }
  memory_map(h);
  map_cases(h, unsigned(cases.size()));
  h.max_cycles = 2000000;
  std::vector<uint8_t> data = random_bytes(h, cases.size() * kCaseBytes);
  h.preload(kCases, data);
  h.preload(kMaskTable, random_bytes(h, 4096));
  init_registers(h);
  DumpArea dump;
  for (unsigned k = 0; k < cases.size(); k++) push_fault_case(h, dump, cases[k], k);
  std::vector<ProgramEntry> program = h.program;
  for (const FaultCase &c : cases) inject_fault(h, c);
  std::set<uint64_t> write_errors;
  for (auto &entry : h.phys.write_error_blocks) write_errors.insert(entry.first);

  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.run_until_done();
  h.final_checks();
  h.expect_forms_executed({"ordered indexed load", "unordered indexed store",
                           "strided segment load", "strided segment store",
                           "unordered indexed segment load", "ordered indexed segment store",
                           "unit-stride load", "unit-stride store", "unit-stride segment load",
                           "unit-stride segment store", "strided load", "strided store"});

  std::vector<ExpectedTrap> expected;
  unsigned                  write_error_cases = 0;
  for (const FaultCase &c : cases) {
    unsigned cause = expected_cause(c);
    if (c.store && c.active && (c.kind == FaultKind::SlvErr || c.kind == FaultKind::DecErr))
      write_error_cases++;
    expected.push_back({c.prog, cause, c.element, c.name()});
  }
  check_traps(h, expected);
  uint32_t logged = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_WR_ERR));
  std::printf("%zu fault cases, %zu traps, %u write errors logged of %u\n", cases.size(),
              h.traps.size(), logged, write_error_cases);
  h.checker.expect(logged == write_error_cases, h.cycle(),
                   "write error count " + std::to_string(logged) + ", expected " +
                       std::to_string(write_error_cases));
  h.apb_write(NCV_RAS_IRQ_STATUS_OFFSET, NCV_RAS_CLASS_MASK);
  h.apb_write(NCV_RAS_LOG_STATUS_OFFSET, NCV_RAS_LOG_VALID);

  // The same program without faults, from the same memory. It runs after a
  // failure too, so that both runs report.
  std::unordered_map<uint64_t, uint8_t> faulted;
  for (auto &entry : h.phys.contents()) faulted[entry.first] = entry.second;
  h.phys.write_error_blocks.clear();
  h.phys.read_error_blocks.clear();
  for (const FaultCase &c : cases) h.pages.set_fault(c.address, 0);
  h.preload(kCases, data);
  h.new_program();
  h.program = program;
  h.traps.clear();
  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.run_until_done();
  h.final_checks();
  unsigned differ = 0;
  for (auto &entry : faulted) {
    if (write_errors.count(entry.first & ~31ull)) continue;
    if (h.phys.read8(entry.first) != entry.second) differ++;
  }
  std::printf("run without faults: %u of %zu bytes differ, %zu traps\n", differ, faulted.size(),
              h.traps.size());
  h.checker.expect(differ == 0, h.cycle(),
                   std::to_string(differ) + " bytes differ from the run without faults");
  h.checker.expect(h.traps.empty(), h.cycle(), "trap in the run without faults");
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Fault-only-first against gathers
// ----------------------------------------------------------------------------

// The V extension has no fault-only-first indexed load, so a fault at
// element 0 and at a later element is placed both in fault-only-first loads
// (trap at element 0, trim later) and in gathers (a precise trap at either
// element). Bus errors, a page-straddling element, a segment form and a
// masked-off element 0 are included.
bool test_fault_first_gather(Harness &h) {
  memory_map(h);
  map_cases(h, 16);
  h.max_cycles = 1000000;
  h.preload(kCases, random_bytes(h, 16 * kCaseBytes));
  init_registers(h);
  DumpArea                  dump;
  std::vector<ExpectedTrap> expected;
  unsigned                  number = 0;

  auto region = [&]() { return kCases + kCaseBytes * number++; };
  auto read_error = [&](uint64_t vaddr, unsigned resp) {
    h.phys.read_error_blocks[physical(h, vaddr) & ~31ull] = resp;
  };
  auto push = [&](const ncv::Request &r, unsigned cause, uint64_t value, const std::string &name) {
    expected.push_back({h.program.size(), cause, value, name});
    h.program.push_back({r});
    ncv::Decoded d = ncv::decode(r.insn, r.vtype);
    dump.registers(h, d.dst.reg, d.dst.regs * d.nf);
  };

  // vle64ff at LMUL 8 with SLVERR and DECERR on the block opening element i
  for (unsigned resp : {2u, 3u}) {
    std::string bus   = resp == 2 ? "SLVERR" : "DECERR";
    unsigned    later = unsigned(h.rng.range(1, 63));
    uint64_t    base  = region();
    read_error(base + 4096, resp);
    push(make(load_ff(64, 8, 10), 64, 3, 64, true, true, base + 4096 - 8 * later), 0, later,
         "vle64ff.v, " + bus + " at element " + std::to_string(later));
    base = region();
    read_error(base + 4096, resp);
    push(make(load_ff(64, 16, 10), 64, 3, 64, false, false, base + 4096), 5, 0,
         "vle64ff.v, " + bus + " at element 0");
  }

  // vlseg2e32ff with DECERR on the block of segment i
  unsigned later = unsigned(h.rng.range(1, 15));
  uint64_t base  = region();
  read_error(base + 4096, 3);
  push(make(load(32, 8, 10, UNIT, kLumopFirst, true, 2), 32, 0, 16, true, false,
            base + 4096 - 8 * later),
       0, later, "vlseg2e32ff.v, DECERR at segment " + std::to_string(later));
  base = region();
  read_error(base + 4096, 3);
  push(make(load(32, 8, 10, UNIT, kLumopFirst, true, 2), 32, 0, 16, false, true, base + 4096), 5,
       0, "vlseg2e32ff.v, DECERR at segment 0");

  // vle32ff with element i across a page boundary and the second page faulting
  later = unsigned(h.rng.range(1, 15));
  base  = region();
  h.pages.set_fault(base + 4096, 1);
  push(make(load_ff(32, 24, 10), 32, 0, 16, true, true, base + 4096 - 4 * later - 2), 0, later,
       "vle32ff.v, element " + std::to_string(later) + " across a faulting page");
  base = region();
  h.pages.set_fault(base + 4096, 1);
  push(make(load_ff(32, 24, 10), 32, 0, 16, false, false, base + 4096 - 2), 13, 0,
       "vle32ff.v, element 0 across a faulting page");

  // Masked vle64ff with the fault under an inactive element: element 0 off
  // and its block in error makes element 1 the first fault, so vl becomes 1
  std::vector<uint8_t> first_off(64, 0xff);
  first_off[0] = 0xfe;
  h.preload(kMaskTable, first_off);
  h.program.push_back({make(load(8, 0, 10, UNIT, kLumopMask), 8, 3, 512, false, false, kMaskTable)});
  base = region();
  read_error(base + 4096, 2);
  push(make(load_ff(64, 8, 10, false), 64, 3, 64, false, false, base + 4096), 0, 1,
       "masked vle64ff.v, element 0 inactive in an SLVERR block");

  // Element i inactive and the first on a faulting page: vl becomes i + 1
  later = unsigned(h.rng.range(1, 60));
  std::vector<uint8_t> mask(64, 0xff);
  mask[later / 8] &= uint8_t(~(1u << (later % 8)));
  h.preload(kMaskTable + 64, mask);
  h.program.push_back({make(load(8, 0, 10, UNIT, kLumopMask), 8, 3, 512, false, false,
                            kMaskTable + 64)});
  base = region();
  h.pages.set_fault(base + 4096, 1);
  push(make(load_ff(64, 8, 10, false), 64, 3, 64, true, false, base + 4096 - 8 * later), 0,
       later + 1, "masked vle64ff.v, element " + std::to_string(later) + " inactive on a faulting page");

  // Gathers with the same fault positions trap at the element, never trim
  for (Mop mop : {INDEX_UNORD, INDEX_ORD}) {
    for (unsigned element : {0u, unsigned(h.rng.range(1, 7))}) {
      base = region();
      std::vector<uint64_t> offsets(8);
      for (unsigned k = 0; k < 8; k++) offsets[k] = 4096 * k + 8 * h.rng.below(400);
      std::vector<uint8_t> table(64);
      for (unsigned k = 0; k < 8; k++)
        for (unsigned b = 0; b < 8; b++) table[8 * k + b] = uint8_t(offsets[k] >> (8 * b));
      h.preload(kIndexTable + 64 * number, table);
      h.program.push_back({make(load(64, 16, 10), 64, 0, 8, false, false, kIndexTable + 64 * number)});
      bool page = mop == INDEX_UNORD;
      if (page) h.pages.set_fault(base + offsets[element], 1);
      else read_error(base + offsets[element], 2);
      push(make(load(64, 8, 10, mop, 16), 64, 0, 8, true, true, base), page ? 13 : 5, element,
           std::string(mop == INDEX_ORD ? "vloxei64.v, SLVERR" : "vluxei64.v, page fault") +
               " at element " + std::to_string(element));
    }
  }

  bool passed = finish_forms(h, {"fault-only-first load", "fault-only-first segment load",
                                 "ordered indexed load", "unordered indexed load"});
  check_traps(h, expected);
  return passed && !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Reset with stores of every form held before commit
// ----------------------------------------------------------------------------

namespace {

// Loads of the held round read the 1 GiB page and stores write the 4 KiB
// pages. A load waits for every older store it may overlap until that store
// is written, and no store of the round ever commits, so a shared region
// would leave the loads behind the stores with no read to reset on.
void separate_loads(Harness &h) {
  constexpr uint64_t kShift = kHuge - kData;
  for (ProgramEntry &entry : h.program) {
    ncv::Request &r = entry.request;
    ncv::Decoded  d = ncv::decode(r.insn, r.vtype);
    bool in_data = r.rs1 >= kData && r.rs1 < kData + kDataBytes;
    bool in_huge = r.rs1 >= kHuge && r.rs1 < kHuge + kDataBytes;
    if (d.kind == ncv::Kind::Load && in_data) r.rs1 += kShift;
    if (d.kind == ncv::Kind::Store && in_huge) r.rs1 -= kShift;
  }
}

}  // namespace

// An unresolved branch tag on the first access keeps every access from
// committing, so stores of every form wait in the store table while loads
// of every form have reads in flight. The unit and the interconnect are then
// reset. No store byte may reach AXI (the harness fails any write that no
// committed store has pending), and a checked run of every form follows,
// with an APB access in the first cycle after reset and predicted branches.
bool test_reset_traffic_stores(Harness &h) {
  constexpr unsigned kReadWaitLimit = 2000;
  matrix_setup(h);
  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.run_until_done();

  h.wrong_path = [&h]() {
    unsigned reg = unsigned(h.rng.range(1, 31));
    uint64_t address = kData + 8 * h.rng.below(kDataBytes / 8 - 8);
    return make(load(64, reg, 10), 64, 0, 8, false, false, address);
  };
  for (unsigned round = 0; round < 2 && !h.checker.failed(); round++) {
    DumpArea dump;
    h.new_program();
    for (unsigned k = 0; k < 44; k++) push_random_form(h, dump, k % unsigned(kEveryForm.size()));
    separate_loads(h);
    h.host.branch_rate = 0.0;
    h.open_branch(0, false, 0);
    h.axi.min_latency = 100;
    h.axi.max_latency = 400;
    unsigned stop     = unsigned(h.rng.range(40, 250));
    for (unsigned k = 0; k < stop; k++) h.step();

    // The drawn stop can fall between the reads, so move it to the next
    // cycle with a read in flight, which the reset must then drop
    unsigned waited = 0;
    while (h.reads_outstanding() == 0 && waited < kReadWaitLimit && !h.checker.failed()) {
      h.step();
      waited++;
    }
    std::printf("reset after %u cycles, %zu of %zu dispatched, %u reads outstanding\n",
                stop + waited, h.next_program_index(), h.program.size(), h.reads_outstanding());
    h.checker.expect(h.next_program_index() > 4, h.cycle(),
                     "too few accesses dispatched before the reset");

    h.checker.expect(h.reads_outstanding() > 0, h.cycle(), "no read in flight at the reset");
    h.reset(4, true);
    h.new_program();
    h.axi.min_latency = 10;
    h.axi.max_latency = 60;
    bool slverr = true;
    h.apb_read(NCV_RAS_ID_OFFSET, &slverr);
    h.checker.expect(!slverr, h.cycle(), "APB read in the first cycle after reset");
    init_registers(h);
    for (unsigned k = 0; k < 44; k++) push_random_form(h, dump, k % unsigned(kEveryForm.size()));
    h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
    h.host.branch_rate = 0.25;
    h.run_until_done();
    if (h.checker.failed()) break;
    h.final_checks();
  }
  h.print_host_cycles();
  h.expect_forms_executed(kEveryForm);
  return !h.checker.failed();
}

namespace {

// ----------------------------------------------------------------------------
// Poisoned store data of strided, indexed and segment stores
// ----------------------------------------------------------------------------

// Flips two bits of the one lane word holding value
bool poison_word(Harness &h, VrfMacros &vrf, uint64_t value) {
  unsigned preg = 0;
  unsigned beat = 0;
  unsigned lane = 0;
  unsigned hits = 0;
  for (unsigned p = 0; p < VrfMacros::kPregs; p++)
    for (unsigned b = 0; b < VrfMacros::kBeats; b++)
      for (unsigned l = 0; l < VrfMacros::kLanes; l++)
        if (vrf.read(p, b, l).data == value) {
          preg = p;
          beat = b;
          lane = l;
          hits++;
        }
  h.checker.expect(hits == 1, h.cycle(), "poison target found " + std::to_string(hits) + " times");
  if (hits != 1) return false;
  auto [first, second] = uncorrectable_pair(h.rng, VrfMacros::kWordBits);
  vrf.flip(preg, beat, lane, first);
  vrf.flip(preg, beat, lane, second);
  return true;
}

}  // namespace

// One data word of each store is poisoned: a strided store, an unordered
// scatter and a segment store each complete with cause 19 at the element
// (segment) holding it and write only the elements below
bool test_poison_store_forms(Harness &h) {
  VrfMacros   vrf;
  std::string error = vrf.open();
  if (!error.empty()) {
    h.checker.fail(0, error);
    return false;
  }
  memory_map(h);
  fill_memory(h);
  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.apb_write(NCV_RAS_IRQ_ENABLE_OFFSET, NCV_RAS_CLASS_MASK);

  // v8 data, v9 second field, v16 indices, each word unique
  std::vector<uint64_t> words;
  while (words.size() < 16) {
    uint64_t value = h.rng.next() | (1ull << 63);
    if (std::find(words.begin(), words.end(), value) == words.end()) words.push_back(value);
  }
  std::vector<uint64_t> offsets;
  while (offsets.size() < 8) {
    uint64_t offset = 8 * h.rng.below(0x400);
    if (std::find(offsets.begin(), offsets.end(), offset) == offsets.end()) offsets.push_back(offset);
  }
  std::vector<uint8_t> image(3 * 64);
  for (unsigned k = 0; k < 16; k++)
    for (unsigned b = 0; b < 8; b++) image[8 * k + b] = uint8_t(words[k] >> (8 * b));
  for (unsigned k = 0; k < 8; k++)
    for (unsigned b = 0; b < 8; b++) image[128 + 8 * k + b] = uint8_t(offsets[k] >> (8 * b));
  h.preload(kInit, image);
  h.program.push_back({make(load(64, 8, 10), 64, 0, 8, false, false, kInit)});
  h.program.push_back({make(load(64, 9, 10), 64, 0, 8, false, false, kInit + 64)});
  h.program.push_back({make(load(64, 16, 10), 64, 0, 8, false, false, kInit + 128)});
  h.run_until_done();
  for (unsigned k = 0; k < 8; k++) h.step();
  if (h.checker.failed()) return false;

  // One element of v8, read by the strided and the segment store, and one
  // of v9, read by the scatter and as field 1 of the segment store
  unsigned strided = unsigned(h.rng.range(1, 7));
  unsigned field   = unsigned(h.rng.range(1, 7));
  if (!poison_word(h, vrf, words[strided]) || !poison_word(h, vrf, words[8 + field])) return false;
  std::printf("poisoned v8[%u] and v9[%u]\n", strided, field);

  h.hw_error_at[h.program.size()] = strided;
  h.hw_error_data.insert(h.program.size());
  h.program.push_back({make(store(64, 8, 10, STRIDED, 11), 64, 0, 8, false, false, kData + 0x1000,
                            4096 + 24)});
  // The scatter stores v9, whose poisoned element is field
  h.hw_error_at[h.program.size()] = field;
  h.hw_error_data.insert(h.program.size());
  h.program.push_back({make(store(64, 9, 10, INDEX_UNORD, 16), 64, 0, 8, false, false,
                            kData + 0x9000)});
  h.hw_error_at[h.program.size()] = std::min(strided, field);
  h.hw_error_data.insert(h.program.size());
  h.program.push_back({make(store(64, 8, 10, UNIT, 0, true, 2), 64, 0, 8, false, false,
                            kData + 0xa000 + 8 * h.rng.below(4))});
  h.run_until_done();
  h.expect_forms_executed({"strided store", "unordered indexed store", "unit-stride segment store"});
  if (h.checker.failed()) return false;

  for (unsigned k = 0; k < 4; k++) h.step();
  uint32_t ue = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_VRF_UE));
  std::printf("VRF_UE count %u\n", ue);
  h.checker.expect(ue >= 2, h.cycle(), "poisoned words not counted as VRF_UE");
  h.apb_write(NCV_RAS_IRQ_STATUS_OFFSET, NCV_RAS_CLASS_MASK);
  h.apb_write(NCV_RAS_LOG_STATUS_OFFSET, NCV_RAS_LOG_VALID);
  h.step();
  h.final_checks();
  return !h.checker.failed();
}

namespace {

// ----------------------------------------------------------------------------
// Load buffer rows and reads still owed
// ----------------------------------------------------------------------------

constexpr uint32_t kRowWatchdog = 0xffff;  // ticks, far above every hold
constexpr unsigned kRowLatency  = 40;
constexpr uint64_t kRowOlder    = kData + 0x2000;
constexpr uint64_t kRowYounger  = kData + 0x4000;
constexpr uint64_t kRowStore    = kData + 0xa000;
constexpr uint64_t kRowMasks    = kCaseMasks;
constexpr uint64_t kBeat        = 32;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

uint32_t vid(unsigned vd) { return opv(0x14, MVV, vd, 0, 0x11); }
uint32_t vmsgtu_vi(unsigned vd, unsigned vs2, unsigned imm) { return opv(0x1e, IVI, vd, vs2, imm); }

// Physical 32-byte blocks of [vaddr, vaddr + bytes)
std::set<uint64_t> blocks_of(Harness &h, uint64_t vaddr, uint64_t bytes) {
  std::set<uint64_t> blocks;
  for (uint64_t byte = vaddr; byte < vaddr + bytes; byte++)
    blocks.insert(physical(h, byte) & ~uint64_t(kBeat - 1));
  return blocks;
}

// Fixed 40-cycle memory without backpressure, prompt host and MMU
void row_setup(Harness &h) {
  memory_map(h);
  fill_memory(h);
  h.axi.fixed         = true;
  h.axi.fixed_latency = kRowLatency;
  h.host.dispatch_gap = 0.0;
  h.host.cmpl_ready   = 1.0;
  h.mmu.min_latency   = 1;
  h.mmu.max_latency   = 1;
  h.mmu.req_ready     = 1.0;
  h.max_cycles        = 100000;
}

// The program is handed over only once the limit is written, so the unit is
// idle until then
bool row_start(Harness &h, const std::vector<ProgramEntry> &program) {
  h.reset(8, true);
  bool ready = h.wait_ready(200);
  h.checker.expect(ready, h.cycle(), "dispatch ready after reset");
  h.apb_write(NCV_RAS_WDOG_LIMIT_OFFSET, kRowWatchdog);
  h.program = program;
  return ready;
}

// A load writes its register group from read data, so it is reported only
// after the beat of every block holding an active byte. Each load's blocks
// are checked against the R beats once its completion is seen, so a report
// ahead of its data fails at once, before any later symptom.
struct ReportWatch {
  struct Load {
    size_t             prog = 0;
    std::set<uint64_t> blocks;
    std::string        name;
    bool               checked = false;
  };
  std::map<uint64_t, std::vector<uint64_t>> beats;
  std::vector<Load>                          loads;

  void attach(Harness &h) {
    h.on_read_beat = [this, &h](unsigned, uint64_t beat, bool) { beats[beat].push_back(h.cycle()); };
  }

  void add(size_t prog, const std::set<uint64_t> &blocks, const std::string &name) {
    loads.push_back({prog, blocks, name, false});
  }

  void poll(Harness &h) {
    for (Load &load : loads) {
      if (load.checked || h.cmpl_cycles.size() <= load.prog || !h.cmpl_cycles[load.prog]) continue;
      load.checked        = true;
      uint64_t reported   = h.cmpl_cycles[load.prog];
      uint64_t dispatched = h.dispatch_cycles[load.prog];
      unsigned missing    = 0;
      uint64_t first      = 0;
      for (uint64_t block : load.blocks) {
        auto it   = beats.find(block);
        bool seen = false;
        if (it != beats.end())
          for (uint64_t cycle : it->second) seen = seen || (cycle >= dispatched && cycle < reported);
        if (!seen && !missing++) first = block;
      }
      h.checker.expect(missing == 0, reported,
                       load.name + " reported at cycle " + std::to_string(reported) + " before " +
                           std::to_string(missing) + " of its " +
                           std::to_string(load.blocks.size()) +
                           " active blocks had a beat, the first at " + hex(first));
    }
  }

  void expect_all_reported(Harness &h) {
    for (const Load &load : loads)
      h.checker.expect(load.checked, h.cycle(), load.name + " never reported");
  }
};

// Prints each read as a rule takes it and each RLAST of a held read, as they
// happen, because a design assertion ends the run
struct HoldLog {
  std::vector<std::pair<unsigned, unsigned>> seen;  // taken and answered per rule

  void poll(Harness &h) {
    seen.resize(h.read_holds.size());
    for (size_t k = 0; k < h.read_holds.size(); k++) {
      const ReadHold &rule = h.read_holds[k];
      if (rule.taken > seen[k].first)
        std::printf("cycle %llu: hold %zu takes ARID %u addr %s len %u\n",
                    (unsigned long long)rule.ar_cycle, k, rule.id, hex(rule.addr).c_str(), rule.len);
      if (rule.answered > seen[k].second)
        std::printf("cycle %llu: hold %zu RLAST\n", (unsigned long long)rule.rlast_cycle, k);
      seen[k] = {rule.taken, rule.answered};
    }
  }
};

// Bytes at store against the bytes that the test put at source, element by
// element, through the bus memory and not the model
unsigned compare_copy(Harness &h, uint64_t store, uint64_t source, uint64_t stride,
                      unsigned elements, unsigned bytes, const std::string &name) {
  unsigned wrong = 0;
  for (unsigned e = 0; e < elements; e++) {
    bool same = true;
    for (unsigned k = 0; k < bytes; k++)
      same = same && h.phys.read8(physical(h, store + bytes * e + k)) ==
                         h.phys.read8(physical(h, source + stride * e + k));
    if (!same && wrong++ < 4)
      h.checker.fail(h.cycle(), name + " element " + std::to_string(e) + " stored from " +
                                    hex(store + bytes * e) + " differs from memory at " +
                                    hex(source + stride * e));
  }
  h.checker.expect(wrong == 0, h.cycle(),
                   name + ": " + std::to_string(wrong) + " of " + std::to_string(elements) +
                       " stored elements differ from memory");
  return wrong;
}

}  // namespace

// ----------------------------------------------------------------------------
// Held read of an older load across the reuse of its rows
// ----------------------------------------------------------------------------

// vlseg2e32.v with its first 32-byte block masked off (L1) is held while a
// vlse64.v at LMUL 8 with 64 single-beat reads (L2) fills the load buffer.
// L2's read of element 60 is held as well. L1 is answered 200 cycles after
// that read's AR, and the element 200 cycles before the end of the hold of
// 600. L2 must not be reported before its element arrives, and the vse64.v
// of its group must store the memory at b + 128 i.
bool test_row_reuse_held(Harness &h) {
  constexpr unsigned kElement        = 60;
  constexpr uint64_t kStride         = 128;
  constexpr uint64_t kOlderRelease   = 200;  // after the element's AR
  constexpr uint64_t kOlderDeadline  = 400;  // after L1's AR, for an element AR that waits on L1
  constexpr uint64_t kElementRelease = 600;  // after the element's AR
  row_setup(h);
  const uint64_t a = kRowOlder;
  const uint64_t b = kRowYounger;
  const uint64_t c = kRowStore;

  std::vector<ProgramEntry> program;
  program.push_back({make(vid(1), 32, 0, 16)});
  program.push_back({make(vmsgtu_vi(0, 1, 3), 32, 0, 16)});
  const size_t older = program.size();
  program.push_back({make(load(32, 8, 10, UNIT, 0, false, 2), 32, 0, 16, false, false, a)});
  const size_t younger = program.size();
  program.push_back({make(load(64, 16, 10, STRIDED, 2), 64, 3, 64, false, false, b, kStride)});
  program.push_back({make(store(64, 16, 10), 64, 3, 64, false, false, c)});
  program.push_back({make(store_whole(8, 10, 2), 64, 0, 0, false, false, kDump)});

  ReadHold older_hold;
  older_hold.paddr      = physical(h, a);
  older_hold.bytes      = 128;
  older_hold.occurrence = 0;
  const size_t older_rule = h.hold_read(older_hold);
  ReadHold element_hold;
  element_hold.paddr       = physical(h, b + kStride * kElement);
  element_hold.bytes       = 8;
  const size_t element_rule = h.hold_read(element_hold);

  // Segments 4 to 15 are active, in blocks 1 to 3 of L1
  ReportWatch watch;
  watch.attach(h);
  watch.add(older, blocks_of(h, a + 32, 96), "vlseg2e32.v (L1)");
  std::set<uint64_t> younger_blocks;
  for (unsigned e = 0; e < 64; e++)
    for (uint64_t block : blocks_of(h, b + kStride * e, 8)) younger_blocks.insert(block);
  watch.add(younger, younger_blocks, "vlse64.v (L2)");

  uint64_t younger_first_ar = 0;
  h.on_read_address = [&](unsigned, uint64_t addr, unsigned) {
    if (!younger_first_ar && younger_blocks.count(addr & ~uint64_t(kBeat - 1)))
      younger_first_ar = h.cycle();
  };
  HoldLog holds;
  bool element_checked = false;
  h.on_sample = [&]() {
    const ReadHold &l1      = h.read_holds[older_rule];
    const ReadHold &element = h.read_holds[element_rule];
    if (l1.taken && !l1.released &&
        ((element.taken && h.cycle() >= element.ar_cycle + kOlderRelease) ||
         h.cycle() >= l1.ar_cycle + kOlderDeadline)) {
      std::printf("cycle %llu: L1 read answered\n", (unsigned long long)h.cycle());
      h.release_read(older_rule);
    }
    if (element.taken && !element.released && h.cycle() >= element.ar_cycle + kElementRelease) {
      std::printf("cycle %llu: element %u read answered\n", (unsigned long long)h.cycle(), kElement);
      h.release_read(element_rule);
    }
    if (!element_checked && h.cmpl_cycles.size() > younger && h.cmpl_cycles[younger]) {
      element_checked   = true;
      uint64_t reported = h.cmpl_cycles[younger];
      h.checker.expect(element.answered && element.rlast_cycle < reported, reported,
                       "vlse64.v (L2) reported at cycle " + std::to_string(reported) +
                           " while its element " + std::to_string(kElement) + " read (ARID " +
                           std::to_string(element.id) + ", AR at cycle " +
                           std::to_string(element.ar_cycle) + ") is still owed");
    }
    watch.poll(h);
    holds.poll(h);
  };

  if (!row_start(h, program)) return false;
  h.run_until_done();
  h.final_checks();
  watch.poll(h);
  watch.expect_all_reported(h);

  const ReadHold &l1      = h.read_holds[older_rule];
  const ReadHold &element = h.read_holds[element_rule];
  uint64_t        origin  = l1.ar_cycle;
  auto            at      = [origin](uint64_t cycle) { return (long long)(cycle - origin); };
  std::printf("from L1's AR: L1 ARID %u ARLEN %u, L2 ARs from %lld, element %u AR at %lld, "
              "L1 RLAST at %lld, L1 reported at %lld, L2 reported at %lld, element RLAST at %lld\n",
              l1.id, l1.len, at(younger_first_ar), kElement, at(element.ar_cycle),
              at(l1.rlast_cycle), at(h.cmpl_cycles[older]), at(h.cmpl_cycles[younger]),
              at(element.rlast_cycle));
  h.checker.expect(l1.taken >= 1 && l1.answered == l1.taken, h.cycle(),
                   "L1's reads were not all held and answered");
  h.checker.expect(element.taken == 1 && element.answered == 1, h.cycle(),
                   "element " + std::to_string(kElement) + " read not held and answered once");
  compare_copy(h, c, b, kStride, 64, 8, "vse64.v of vlse64.v");
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Held read of an inactive block across the reuse of its row
// ----------------------------------------------------------------------------

namespace {

enum class RowOlder { Segment, Unit, Strided };

struct RowCase {
  RowOlder    older           = RowOlder::Segment;
  bool        strided_younger = false;
  unsigned    inactive        = 0;  // leading inactive elements or segments
  bool        late            = false;
  std::string name;
};

// Each older load covers 256 bytes, two lines of 128, with a block at the
// start of the first line inactive, and takes eight rows of the load
// buffer after the one of the mask load. The younger loads take the other
// 55 rows, and their 57th beat is the first that can take a row of the
// older load. With late set, the read of that beat is answered after 400
// cycles, so it is still owed when the older load's read returns,
// otherwise every younger read has its data by then.
const RowCase kRowCases[] = {
    {RowOlder::Segment, true, 4, false, "vlseg2e32.v, first block inactive, vlse64.v"},
    {RowOlder::Segment, false, 4, true, "vlseg2e32.v, first block inactive, vle64.v answered late"},
    {RowOlder::Unit, true, 12, true, "vle64.v, first three blocks inactive, vlse64.v answered late"},
    {RowOlder::Strided, true, 8, false, "vlse32.v, first block inactive, vlse64.v"},
    {RowOlder::Strided, false, 8, true, "vlse32.v, first block inactive, vle64.v answered late"},
};

// Unit-stride younger loads by LMUL and vl, after a vlse64.v of 56
// single-beat reads (the first entry): four single-beat loads, one of which
// can take a freed row, and two more groups. A vle64.v waits for all of its
// rows, so a four-beat burst would never take a single freed row.
const std::pair<int, unsigned> kRowUnitLoads[] = {
    {3, 56}, {0, 4}, {0, 4}, {0, 4}, {0, 4}, {3, 64}, {3, 64},
};

}  // namespace

// The older load is masked so that its leading elements, and at random
// later ones, are inactive: a vlseg2e32.v at LMUL 2, a vle64.v at LMUL 4 or
// a vlse32.v at LMUL 4 with a stride of 4 bytes. Every read of it is held
// until the younger loads have asked for 68 more beats, enough to take
// every row of the load buffer, or for 300 cycles when they stop short of
// that. The younger loads, three vlse64.v at LMUL 8 or the vle64.v of
// kRowUnitLoads, are each stored and compared with memory.
bool test_row_reuse_inactive(Harness &h, unsigned which) {
  constexpr unsigned kReleaseBeats    = 68;
  constexpr uint64_t kReleaseDeadline = 300;
  constexpr unsigned kWrapBeat        = 57;
  constexpr unsigned kLateLatency     = 400;
  const RowCase     &rows             = kRowCases[which];
  row_setup(h);
  std::printf("%s\n", rows.name.c_str());

  // Leading elements off, the rest on with probability 0.7 and the last on
  const unsigned older_vl = rows.older == RowOlder::Strided ? 64 : 32;
  const unsigned element  = rows.older == RowOlder::Strided ? 4 : 8;
  std::vector<uint8_t> mask(8, 0);
  for (unsigned e = rows.inactive; e < older_vl; e++)
    if (h.rng.chance(0.7)) mask[e / 8] |= uint8_t(1u << (e % 8));
  mask[(older_vl - 1) / 8] |= uint8_t(1u << ((older_vl - 1) % 8));
  mask[rows.inactive / 8] |= uint8_t(1u << (rows.inactive % 8));
  h.preload(kRowMasks, mask);

  const uint64_t a = kRowOlder;
  std::vector<ProgramEntry> program;
  program.push_back({make(load(8, 0, 10, UNIT, kLumopMask), 8, 0, 64, false, false, kRowMasks)});
  const size_t older = program.size();
  switch (rows.older) {
    case RowOlder::Segment:
      program.push_back({make(load(32, 8, 10, UNIT, 0, false, 2), 32, 1, older_vl, false, false, a)});
      break;
    case RowOlder::Unit:
      program.push_back({make(load(64, 8, 10, UNIT, 0, false), 64, 2, older_vl, false, false, a)});
      break;
    case RowOlder::Strided:
      program.push_back({make(load(32, 8, 10, STRIDED, 11, false), 32, 2, older_vl, false, false, a,
                              element)});
      break;
  }
  std::set<uint64_t> older_blocks;
  for (unsigned e = 0; e < older_vl; e++)
    if (mask[e / 8] >> (e % 8) & 1)
      for (uint64_t block : blocks_of(h, a + element * e, element)) older_blocks.insert(block);
  ReportWatch watch;
  watch.attach(h);
  watch.add(older, older_blocks, "older load");

  // Younger loads, each followed by its store
  struct Copy {
    uint64_t source;
    uint64_t stride;
    uint64_t store;
    unsigned elements;
  };
  std::vector<Copy>  copies;
  std::set<uint64_t> younger_blocks;
  unsigned           count  = rows.strided_younger ? 3 : unsigned(std::size(kRowUnitLoads));
  uint64_t           source = kRowYounger;
  uint64_t           target = kRowStore;
  for (unsigned k = 0; k < count; k++) {
    int  lmul = rows.strided_younger ? 3 : kRowUnitLoads[k].first;
    Copy copy;
    copy.stride    = rows.strided_younger || k == 0 ? 128 : 8;
    copy.elements  = rows.strided_younger ? 64 : kRowUnitLoads[k].second;
    copy.source    = source;
    copy.store     = target;
    source        += rows.strided_younger || k == 0 ? 0x2000 : 8 * copy.elements;
    target        += 8 * copy.elements;
    unsigned group = k % 2 ? 24 : 16;
    std::set<uint64_t> blocks;
    for (unsigned e = 0; e < copy.elements; e++)
      for (uint64_t block : blocks_of(h, copy.source + copy.stride * e, 8)) blocks.insert(block);
    watch.add(program.size(), blocks, "younger load " + std::to_string(k));
    younger_blocks.insert(blocks.begin(), blocks.end());
    if (rows.strided_younger || k == 0)
      program.push_back({make(load(64, group, 10, STRIDED, 11), 64, lmul, copy.elements, false,
                              false, copy.source, copy.stride)});
    else
      program.push_back({make(load(64, group, 10), 64, lmul, copy.elements, false, false, copy.source)});
    program.push_back({make(store(64, group, 10), 64, lmul, copy.elements, false, false, copy.store)});
    copies.push_back(copy);
  }
  program.push_back({make(store_whole(8, 10, 4), 64, 0, 0, false, false, kDump)});

  ReadHold hold;
  hold.paddr      = physical(h, a);
  hold.bytes      = uint64_t(element) * older_vl;
  hold.occurrence = 0;
  const size_t rule = h.hold_read(hold);
  unsigned younger_asked = 0;
  h.read_latency = [&](unsigned, uint64_t addr, unsigned len) {
    if (!younger_blocks.count(addr & ~uint64_t(kBeat - 1))) return kRowLatency;
    unsigned first = younger_asked + 1;
    younger_asked += len + 1;
    bool late = rows.late && first <= kWrapBeat && younger_asked >= kWrapBeat;
    return late ? kLateLatency : kRowLatency;
  };

  const uint64_t inactive      = physical(h, a);
  bool           inactive_read = false;
  unsigned       younger_beats = 0;
  HoldLog        holds;
  h.on_read_address = [&](unsigned, uint64_t addr, unsigned len) {
    uint64_t first = addr & ~uint64_t(kBeat - 1);
    uint64_t last  = first + uint64_t(kBeat) * len;
    if (inactive >= first && inactive <= last) inactive_read = true;
    const ReadHold &older_rule = h.read_holds[rule];
    if (older_rule.taken && !older_rule.released && younger_blocks.count(first))
      younger_beats += len + 1;
  };
  h.on_sample = [&]() {
    const ReadHold &older_rule = h.read_holds[rule];
    if (older_rule.taken && !older_rule.released &&
        (younger_beats >= kReleaseBeats || h.cycle() >= older_rule.ar_cycle + kReleaseDeadline)) {
      std::printf("cycle %llu: older reads answered, %u younger beats asked for since the first\n",
                  (unsigned long long)h.cycle(), younger_beats);
      h.release_read(rule);
    }
    watch.poll(h);
    holds.poll(h);
  };

  if (!row_start(h, program)) return false;
  h.run_until_done();
  h.final_checks();
  watch.poll(h);
  watch.expect_all_reported(h);

  // A design that reads no inactive block cannot reach the fault on this
  // path, which is reported but is no failure
  const ReadHold &older_rule = h.read_holds[rule];
  std::printf("%u older reads held, inactive block %s, released after %u younger beats\n",
              older_rule.taken, inactive_read ? "read" : "never read", younger_beats);
  h.checker.expect(older_rule.taken >= 1 && older_rule.answered == older_rule.taken, h.cycle(),
                   "older reads not all held and answered");
  for (unsigned k = 0; k < copies.size(); k++)
    compare_copy(h, copies[k].store, copies[k].source, copies[k].stride, copies[k].elements, 8,
                 "younger load " + std::to_string(k));
  return !h.checker.failed();
}

bool test_row_reuse_inactive_segment_strided(Harness &h) { return test_row_reuse_inactive(h, 0); }
bool test_row_reuse_inactive_segment_unit(Harness &h) { return test_row_reuse_inactive(h, 1); }
bool test_row_reuse_inactive_unit_strided(Harness &h) { return test_row_reuse_inactive(h, 2); }
bool test_row_reuse_inactive_strided_strided(Harness &h) { return test_row_reuse_inactive(h, 3); }
bool test_row_reuse_inactive_strided_unit(Harness &h) { return test_row_reuse_inactive(h, 4); }

// ----------------------------------------------------------------------------
// Row reuse under random read latency
// ----------------------------------------------------------------------------

namespace {

// One access of the form on a group at v8, v16 or v24, with its mask load,
// the index clamp of a gather and one whole-group store of its
// destination. Strided loads use narrow elements at LMUL 1/2 to 2, so that
// they read many single beats into few physical registers, and several
// loads can be in flight while one read is held.
bool push_row_access(Harness &h, MemForm form, uint64_t &dump) {
  Rng &rng      = h.rng;
  bool narrow   = form.mop == STRIDED && !form.store;
  form.eew      = narrow ? 8u << rng.below(2) : 8u << rng.below(4);
  if (form.nf > 1) form.nf = unsigned(rng.range(2, 4));
  int lmul      = narrow ? int(rng.range(0, 2)) - 1 : int(rng.range(0, 4)) - 1;
  int sew       = pick_sew(rng, form, lmul);
  if (sew < 0) return false;
  bool     indexed = is_indexed(form.mop);
  unsigned reg     = 8 * unsigned(rng.range(1, 3));
  unsigned index   = 8 * unsigned(rng.range(1, 3));
  if (indexed && index == reg) return false;
  bool     vm    = form.store && rng.chance(0.5);
  unsigned field = indexed ? index : form.mop == STRIDED ? 11 : 0;
  uint32_t insn  = form.store ? store(form.eew, reg, 10, form.mop, field, vm, form.nf)
                              : load(form.eew, reg, 10, form.mop, field, vm, form.nf);
  ncv::Request r = make(insn, unsigned(sew), lmul, 0, rng.chance(0.5), rng.chance(0.5));
  ncv::Decoded d = ncv::decode(r.insn, r.vtype);
  const ncv::Operand &data = form.store ? d.src3 : d.dst;
  if (!d.legal || data.regs * d.nf > 8 || (indexed && d.src2.regs > 8)) return false;
  unsigned vlmax = ncv::vlmax(r.vtype);
  r.vl           = rng.chance(narrow ? 0.6 : 0.3) ? vlmax : rng.range(1, vlmax);
  r.rs2 = form.mop == STRIDED ? uint64_t(pick_stride(rng, d.nf * data.eew / 8, r.vl)) : 0;
  r.rs1 = (rng.chance(0.25) ? kHuge : kData) + 0x7000 + rng.below(0x2000);
  if (rng.chance(0.75)) r.rs1 &= ~uint64_t(std::max(1u, data.eew / 8) - 1);

  if (!vm)
    h.program.push_back({make(load(8, 0, 10, UNIT, kLumopMask), 8, 3, 512, false, false,
                              kMaskTable + 64 * rng.below(63))});
  if (indexed) {
    uint64_t     clamp   = d.src2.eew == 8 ? 0xff : 0x3ff8;
    ncv::Request masking = make(opv(0x09, IVX, d.src2.reg, d.src2.reg, 12), d.src2.eew,
                                d.src2.emul, 0, false, false, clamp);
    masking.vl = ncv::vlmax(masking.vtype);
    h.program.push_back({masking});
  }
  h.program.push_back({r});
  if (!form.store) {
    h.checker.expect(dump + 512 <= kDump + kDumpBytes, 0, "register dump area exhausted");
    h.program.push_back({make(store_whole(reg, 10, 8), 64, 0, 0, false, false, dump)});
    dump += 512;
  }
  return true;
}

}  // namespace

// Masked unit-stride, strided and segment loads, gathers and stores, with
// unit-stride segment and strided loads drawn most often. The mask table
// has runs of clear bytes, the first eight bytes of each mask among them,
// so that whole 32-byte blocks of a load are inactive. Each read is
// answered 20 to 40 cycles after its AR, or one in twenty 250 to 300.
bool test_row_reuse_random(Harness &h) {
  constexpr unsigned kAccesses = 400;
  matrix_setup(h);
  std::vector<uint8_t> masks(4096);
  for (size_t k = 0; k < masks.size(); k += 4) {
    uint64_t kind = k % 64 < 8 ? h.rng.below(2) * 4 : h.rng.below(10);
    for (size_t b = k; b < k + 4; b++)
      masks[b] = kind < 4 ? 0x00 : kind < 6 ? 0xff : uint8_t(h.rng.next());
  }
  h.preload(kMaskTable, masks);
  h.axi.ar_ready       = 1.0;
  h.host.dispatch_gap  = 0.05;
  h.host.cmpl_ready    = 1.0;
  h.read_latency = [&h](unsigned, uint64_t, unsigned) {
    return unsigned(h.rng.chance(0.05) ? h.rng.range(250, 300) : h.rng.range(20, 40));
  };

  // Each form in turn once, then by weight
  static const MemForm kForms[] = {
      {false, UNIT, 0, 2, 0},      {false, STRIDED, 0, 1, 0},   {false, UNIT, 0, 1, 0},
      {false, STRIDED, 0, 2, 0},   {false, INDEX_ORD, 0, 1, 0}, {false, INDEX_UNORD, 0, 1, 0},
      {true, UNIT, 0, 1, 0},       {true, STRIDED, 0, 1, 0},
  };
  static const unsigned kWeights[] = {30, 25, 12, 10, 5, 5, 7, 6};
  constexpr unsigned    kFormCount = sizeof kForms / sizeof kForms[0];
  auto draw = [&h](unsigned k) {
    if (k < kFormCount) return k;
    uint64_t pick = h.rng.below(100);
    unsigned form = 0;
    while (pick >= kWeights[form]) pick -= kWeights[form++];
    return form;
  };
  unsigned count = 0;
  uint64_t dump  = kDump;
  for (unsigned k = 0; k < kAccesses; k++)
    for (unsigned attempt = 0; attempt < 50; attempt++)
      if (push_row_access(h, kForms[draw(k)], dump)) {
        count++;
        break;
      }

  // Loads read the 1 GiB page and stores write the 4 KiB pages, so that no
  // load waits for an older store's B response
  separate_loads(h);
  std::printf("%u accesses\n", count);
  h.checker.expect(count == kAccesses, 0, "no legal access drawn for some forms");
  return finish_forms(h, {"unit-stride load", "unit-stride segment load", "strided load",
                          "strided segment load", "ordered indexed load", "unordered indexed load",
                          "unit-stride store", "strided store"});
}

// ----------------------------------------------------------------------------
// Strided load with a skip at a multiple of 128 rows
// ----------------------------------------------------------------------------

namespace {

constexpr unsigned kLapRows    = 128;   // per-load row counts wrap here
constexpr unsigned kRingRows   = 64;
constexpr uint64_t kLapHold    = 400;   // held read, cycles after its AR
constexpr uint64_t kLapStall   = 5000;  // cycles without a completion or commit
constexpr uint64_t kLapRegion  = 0x2000;
constexpr unsigned kLapRandoms = 6;     // loads per random run

struct LapCase {
  std::string name;
  unsigned    eew     = 8;
  unsigned    nf      = 1;
  int         lmul    = 0;  // log2, at SEW 8
  unsigned    vl      = 0;
  bool        vta     = false;
  bool        vma     = false;
  uint64_t    base    = 0;
  int64_t     stride  = 0;
  unsigned    reg     = 8;
  unsigned    lap     = 1;  // the skip takes row 128 * lap - 1
  unsigned    skip    = 0;  // masked-off segment that takes it
  uint64_t    bound   = 0;  // first AR to completion
  bool        random  = false;
  double      density = 1.0;  // chance of an active segment under a random mask
};

// One block of one segment and the load buffer row that the walk gives it
struct LapPiece {
  unsigned segment = 0;
  unsigned piece   = 0;
  unsigned row     = 0;
  uint64_t block   = 0;  // physical
};

// Pieces, mask and reads of one load
struct LapLoad {
  LapCase               lap;
  size_t                index = 0;
  std::vector<LapPiece> pieces;
  std::vector<bool>     active;
  std::vector<uint64_t> requested;
  uint64_t              first_ar = 0;
  uint64_t              last_ar  = 0;
  unsigned              ars      = 0;
};

uint32_t vmsne_vx(unsigned vd, unsigned vs2, unsigned rs1) { return opv(0x19, IVX, vd, vs2, rs1); }

// A segment takes one row per block it touches. It shares the last row of
// the segment below only for a stride in [-64, 63] without overlap, when it
// starts in that block.
std::vector<LapPiece> lap_pieces(Harness &h, const LapCase &lap) {
  const uint64_t bytes = uint64_t(lap.nf) * lap.eew / 8;
  const uint64_t span  = uint64_t(lap.stride < 0 ? -lap.stride : lap.stride);
  const bool     small = lap.stride >= -64 && lap.stride <= 63 && span >= bytes;
  std::vector<LapPiece> pieces;
  uint64_t last_block = UINT64_MAX;
  unsigned next_row   = 0;
  for (unsigned e = 0; e < lap.vl; e++) {
    uint64_t start = lap.base + uint64_t(lap.stride) * e;
    uint64_t first = start & ~uint64_t(kBeat - 1);
    uint64_t last  = (start + bytes - 1) & ~uint64_t(kBeat - 1);
    for (uint64_t block = first; block <= last; block += kBeat) {
      bool     shared = small && block == first && block == last_block;
      LapPiece piece;
      piece.segment = e;
      piece.piece   = unsigned((block - first) / kBeat);
      piece.row     = shared ? next_row - 1 : next_row++;
      piece.block   = physical(h, block);
      pieces.push_back(piece);
    }
    last_block = last;
  }
  return pieces;
}

// Each load is followed by the store of its group. A single directed load
// has the read of the row 63 below its skip held, so the ring is full when
// the skip goes out. Random loads read at 20 to 300 cycles.
bool run_ring_lap(Harness &h, const std::vector<LapCase> &laps, uint64_t release = 0) {
  row_setup(h);
  h.stall_cycles = kLapStall;
  const bool directed = laps.size() == 1 && !laps[0].random;

  // Old destinations
  std::vector<ProgramEntry> program;
  for (unsigned reg = 8; reg < 32; reg += 8) program.push_back({make(vid(reg), 8, 3, 512)});

  std::vector<LapLoad> loads(laps.size());
  std::map<uint64_t, std::vector<std::pair<size_t, size_t>>> by_block;  // load and piece
  for (size_t n = 0; n < laps.size(); n++) {
    LapLoad       &load_state = loads[n];
    const LapCase &lap        = laps[n];
    load_state.lap            = lap;
    load_state.pieces         = lap_pieces(h, lap);
    const unsigned lap_row    = kLapRows * lap.lap - 1;
    unsigned       skip_row   = 0;
    for (const LapPiece &piece : load_state.pieces)
      if (piece.segment == lap.skip) skip_row = std::max(skip_row, piece.row);
    std::printf("load %zu, %s: vl %u, vta %d, vma %d, base %s, stride %lld, %u rows, segment %u "
                "masked off at row %u\n",
                n, lap.name.c_str(), lap.vl, int(lap.vta), int(lap.vma), hex(lap.base).c_str(),
                (long long)lap.stride, load_state.pieces.back().row + 1, lap.skip, skip_row);
    if (skip_row != lap_row) {
      h.checker.fail(0, "case places the skip at row " + std::to_string(skip_row) + ", not " +
                            std::to_string(lap_row));
      return false;
    }

    // Mask: segment skip % 256 off in each 256, or at random with skip off
    load_state.active.assign(lap.vl, true);
    if (lap.random) {
      std::vector<uint8_t> mask(64, 0);
      for (unsigned e = 0; e < 512; e++)
        if (e != lap.skip && h.rng.chance(lap.density)) mask[e / 8] |= uint8_t(1u << (e % 8));
      for (unsigned e = 0; e < lap.vl; e++) load_state.active[e] = mask[e / 8] >> (e % 8) & 1;
      h.preload(kRowMasks + 64 * n, mask);
      program.push_back({make(load(8, 0, 10, UNIT, kLumopMask), 8, 3, 512, false, false,
                              kRowMasks + 64 * n)});
    } else {
      program.push_back({make(vmsne_vx(0, 24, 10), 8, 3, 512, false, false, lap.skip % 256)});
      for (unsigned e = 0; e < lap.vl; e++) load_state.active[e] = e % 256 != lap.skip % 256;
    }

    load_state.index     = program.size();
    ncv::Request request = make(load(lap.eew, lap.reg, 10, STRIDED, 11, false, lap.nf), 8,
                                lap.lmul, lap.vl, lap.vta, lap.vma, lap.base, uint64_t(lap.stride));
    ncv::Decoded decoded = ncv::decode(request.insn, request.vtype);
    unsigned     regs    = decoded.dst.regs * decoded.nf;
    h.checker.expect(decoded.legal && (regs == 4 || regs == 8), 0,
                     lap.name + " is not a legal load into a group of 4 or 8 registers");
    program.push_back({request});
    program.push_back({make(store_whole(lap.reg, 10, regs), 64, 0, 0, false, false,
                            kDump + 512 * n)});
    for (size_t k = 0; k < load_state.pieces.size(); k++)
      by_block[load_state.pieces[k].block].push_back({n, k});
    load_state.requested.assign(load_state.pieces.size(), 0);
  }
  if (h.checker.failed()) return false;

  // Held read at the row 63 below the skip's
  const unsigned  lap_row  = kLapRows * laps[0].lap - 1;
  const unsigned  held_row = lap_row - (kRingRows - 1);
  const LapPiece *held     = nullptr;
  size_t          held_rule = 0;
  if (directed) {
    for (const LapPiece &piece : loads[0].pieces)
      if (!held && piece.row == held_row) held = &piece;
    h.checker.expect(held && loads[0].active[held->segment], 0,
                     "row " + std::to_string(held_row) + " belongs to no active segment");
    if (h.checker.failed()) return false;
    ReadHold hold;
    hold.paddr = held->block;
    held_rule  = h.hold_read(hold);
  } else {
    h.read_latency = [&h](unsigned, uint64_t, unsigned) { return unsigned(h.rng.range(20, 300)); };
  }

  ReportWatch watch;
  watch.attach(h);
  for (size_t n = 0; n < loads.size(); n++) {
    std::set<uint64_t> blocks;
    for (const LapPiece &piece : loads[n].pieces)
      if (loads[n].active[piece.segment]) blocks.insert(piece.block);
    watch.add(loads[n].index, blocks, "load " + std::to_string(n) + ", " + laps[n].name);
  }

  h.on_read_address = [&](unsigned, uint64_t addr, unsigned len) {
    for (unsigned beat = 0; beat <= len; beat++) {
      auto it = by_block.find((addr & ~uint64_t(kBeat - 1)) + uint64_t(kBeat) * beat);
      if (it == by_block.end()) continue;
      std::set<size_t> seen;
      for (auto [n, k] : it->second) {
        LapLoad &load_state = loads[n];
        if (seen.insert(n).second) {
          if (!load_state.first_ar) load_state.first_ar = h.cycle();
          load_state.last_ar = h.cycle();
          load_state.ars++;
        }
        if (!load_state.requested[k]) load_state.requested[k] = h.cycle();
      }
    }
  };

  // At the release, rows up to the skip's must be requested and none past it
  uint64_t released   = 0;
  unsigned short_rows = 0;
  unsigned past_rows  = 0;
  HoldLog  holds;
  h.on_sample = [&]() {
    if (directed && !released) {
      const LapLoad  &only = loads[0];
      const ReadHold &rule = h.read_holds[held_rule];
      uint64_t at = release ? (only.first_ar ? only.first_ar + release : UINT64_MAX)
                            : (rule.taken ? rule.ar_cycle + kLapHold : UINT64_MAX);
      if (h.cycle() >= at) {
        released = h.cycle();
        for (size_t k = 0; k < only.pieces.size(); k++) {
          const LapPiece &piece = only.pieces[k];
          if (piece.row <= lap_row && only.active[piece.segment] && !only.requested[k]) short_rows++;
          if (piece.row > lap_row && only.requested[k]) past_rows++;
        }
        h.release_read(held_rule);
      }
    }
    watch.poll(h);
    holds.poll(h);
  };

  if (!row_start(h, program)) return false;
  h.run_until_done();
  h.final_checks();
  watch.poll(h);

  // Completion, or the segments never requested
  for (size_t n = 0; n < loads.size(); n++) {
    const LapLoad &load_state = loads[n];
    const LapCase &lap        = load_state.lap;
    std::string    name       = "load " + std::to_string(n) + ", " + lap.name + ",";
    auto     at        = [&load_state](uint64_t cycle) { return (long long)(cycle - load_state.first_ar); };
    uint64_t completed = h.cmpl_cycles.size() > load_state.index ? h.cmpl_cycles[load_state.index] : 0;
    unsigned missing   = 0;
    unsigned low       = ~0u;
    unsigned high      = 0;
    unsigned wanted    = 0;
    for (size_t k = 0; k < load_state.pieces.size(); k++) {
      const LapPiece &piece = load_state.pieces[k];
      if (!load_state.active[piece.segment]) continue;
      wanted++;
      if (load_state.requested[k]) continue;
      missing++;
      low  = std::min(low, piece.segment);
      high = std::max(high, piece.segment);
    }
    std::printf("load %zu from its first AR: %u ARs for %u active pieces, last AR at %lld, "
                "completed at %lld\n",
                n, load_state.ars, wanted, at(load_state.last_ar), completed ? at(completed) : -1ll);
    if (!completed) {
      std::string what = name + " never completed: ";
      what += missing ? "no AR for " + std::to_string(missing) + " active pieces of segments " +
                            std::to_string(low) + " to " + std::to_string(high)
                      : "every active piece was requested";
      what += ", mem_idle_o " + std::to_string(int(h.mem_idle())) + ", " +
              std::to_string(h.reads_outstanding()) + " reads outstanding";
      h.checker.fail(h.cycle(), what);
      break;
    }
    h.checker.expect(completed - load_state.first_ar <= lap.bound, completed,
                     name + " completed " + std::to_string(completed - load_state.first_ar) +
                         " cycles after its first AR, limit " + std::to_string(lap.bound));
    h.checker.expect(missing == 0, h.cycle(),
                     name + " " + std::to_string(missing) + " active pieces never requested");
  }
  if (h.cmpl_cycles.size() > loads.back().index && h.cmpl_cycles[loads.back().index])
    watch.expect_all_reported(h);

  if (directed) {
    const ReadHold &rule = h.read_holds[held_rule];
    auto at = [&loads](uint64_t cycle) { return (long long)(cycle - loads[0].first_ar); };
    std::printf("held read of segment %u piece %u (row %u): AR at %lld, answered from %lld, "
                "RLAST at %lld\n",
                held->segment, held->piece, held_row, at(rule.ar_cycle), at(released),
                at(rule.rlast_cycle));
    h.checker.expect(rule.taken == 1 && rule.answered == 1 && released > rule.ar_cycle,
                     h.cycle(), "read of row " + std::to_string(held_row) +
                                    " not held from its AR and answered once");
    h.checker.expect(released && short_rows == 0 && past_rows == 0, released,
                     "ring not full at the release: " + std::to_string(short_rows) +
                         " active pieces up to row " + std::to_string(lap_row) +
                         " without an AR, " + std::to_string(past_rows) + " past it with one");
  }
  return !h.checker.failed();
}

}  // namespace

// vlse8.v at LMUL 4 with a 64-byte stride takes one row per element, and
// element 127 is masked off. Element 64's read is answered 472 cycles after
// the first AR, so the ring is full with rows 64 to 127 when the skip of
// element 127 goes out.
bool test_ring_lap_skip(Harness &h) {
  LapCase lap;
  lap.name   = "vlse8.v";
  lap.lmul   = 2;
  lap.vl     = 200;
  lap.base   = kRowOlder;
  lap.stride = 64;
  lap.skip   = 127;
  lap.bound  = 2000;
  return run_ring_lap(h, {lap}, 472);
}

// The same at LMUL 8 and vl 400, with the skip at row 255, element 192's
// read held and both policies agnostic. The 144 rows past the skip are more
// than the ring can take before the skip's row is freed.
bool test_ring_lap_skip_second(Harness &h) {
  LapCase lap;
  lap.name   = "vlse8.v";
  lap.lmul   = 3;
  lap.vl     = 400;
  lap.vta    = true;
  lap.vma    = true;
  lap.base   = kRowOlder;
  lap.stride = 64;
  lap.lap    = 2;
  lap.skip   = 255;
  lap.bound  = 2000;
  return run_ring_lap(h, {lap});
}

// vlsseg2e8.v whose segments start at byte 31 of a block, so each takes two
// rows. Segment 63, masked off, takes rows 126 and 127 while the read of
// segment 32's first block is held.
bool test_ring_lap_skip_segment(Harness &h) {
  LapCase lap;
  lap.name   = "vlsseg2e8.v";
  lap.nf     = 2;
  lap.lmul   = 2;
  lap.vl     = 200;
  lap.vta    = true;
  lap.base   = kRowOlder + 31;
  lap.stride = 64;
  lap.skip   = 63;
  lap.bound  = 3000;
  return run_ring_lap(h, {lap});
}

// Six vlse32.v at SEW 8 and LMUL 2, each with a stride of -64 from 2 bytes
// below a block boundary in its own 8 KiB, so every element takes two rows
// and element 63's second is row 127. Each mask is random with element 63
// off, and every read is answered 20 to 300 cycles after its AR. A load
// meets the full ring at its skip only on some seeds, so one run has six.
bool test_ring_lap_random(Harness &h) {
  std::vector<LapCase> laps;
  for (unsigned n = 0; n < kLapRandoms; n++) {
    LapCase lap;
    lap.name    = "vlse32.v";
    lap.eew     = 32;
    lap.lmul    = 1;
    lap.vl      = 108;
    lap.vta     = h.rng.chance(0.5);
    lap.vma     = h.rng.chance(0.5);
    lap.base    = kData + kLapRegion * (n + 1) + 64 * 107 + 32 * h.rng.range(1, 39) - 2;
    lap.stride  = -64;
    lap.reg     = 8 * (n % 3 + 1);
    lap.skip    = 63;
    lap.bound   = 10000;
    lap.random  = true;
    lap.density = 0.9;
    laps.push_back(lap);
  }
  return run_ring_lap(h, laps);
}

}  // namespace tb

// ============================================================================
// tb_tests_rules.cpp
// Indexed store matrix, poisoned faulting stores, partway segment faults
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <utility>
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
constexpr uint64_t kTables     = 0x81000000ull;   // register images, never stored to
constexpr uint64_t kTableBytes = 0x8000;
constexpr uint64_t kMasks      = kTables + 0x2000;
constexpr uint64_t kSources    = kTables + 0x4000;
constexpr uint64_t kHuge       = 0x100000000ull;  // 32 KiB used of one 1 GiB page
constexpr uint64_t kHugePhys   = 0x8000000000ull;
constexpr uint64_t kDump       = 0x98000000ull;   // register dumps
constexpr uint64_t kDumpBytes  = 0x40000;
constexpr uint64_t kCases      = 0xd0000000ull;   // 32 KiB per case
constexpr uint64_t kCaseBytes  = 0x8000;
constexpr uint64_t kCasesPhys  = 0x2000000000ull;

// 4 KiB pages on shuffled physical pages with a gap after each, so that an
// element across a page is right only with both translations
void map_shuffled(Harness &h, uint64_t vaddr, uint64_t paddr, uint64_t bytes) {
  unsigned              pages = unsigned(bytes / 4096);
  std::vector<uint64_t> frames(pages);
  for (unsigned k = 0; k < pages; k++) frames[k] = paddr + 8192ull * k;
  for (unsigned k = pages; k > 1; k--) std::swap(frames[k - 1], frames[h.rng.below(k)]);
  for (unsigned k = 0; k < pages; k++) h.pages.map(vaddr + 4096ull * k, frames[k], 4096, PAGE_4K);
}

void memory_map(Harness &h, unsigned cases) {
  map_shuffled(h, kData, kDataPhys, kDataBytes);
  if (cases) map_shuffled(h, kCases, kCasesPhys, cases * kCaseBytes);
  h.pages.map(kTables, kTables, kTableBytes, PAGE_4K);
  h.pages.map(kDump, kDump, kDumpBytes, PAGE_4K);
  h.pages.map(kHuge, kHugePhys, 1ull << 30, PAGE_1G);
}

std::vector<uint8_t> random_bytes(Harness &h, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (auto &byte : bytes) byte = uint8_t(h.rng.next());
  return bytes;
}

// Bus bytes at a virtual address through the page table
std::vector<uint8_t> bus_bytes(Harness &h, uint64_t vaddr, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (size_t k = 0; k < count; k++) {
    uint64_t         base  = 0;
    const PageEntry *entry = h.pages.lookup(vaddr + k, &base);
    bytes[k] = entry ? h.phys.read8((entry->ppn << 12) + (vaddr + k - base)) : 0;
  }
  return bytes;
}

bool start(Harness &h) {
  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  return !h.checker.failed();
}

// Traps and trims the host took for one program index, in order
std::vector<std::pair<unsigned, uint64_t>> traps_of(const Harness &h, size_t prog) {
  std::vector<std::pair<unsigned, uint64_t>> seen;
  for (const Harness::Trap &trap : h.traps)
    if (trap.prog == prog) seen.push_back({trap.cause, trap.vstart});
  return seen;
}

std::string trap_list(const std::vector<std::pair<unsigned, uint64_t>> &traps) {
  std::string text;
  for (auto &trap : traps)
    text += (text.empty() ? "" : ", ") + std::string("cause ") + std::to_string(trap.first) +
            " at " + std::to_string(trap.second);
  return text.empty() ? "none" : text;
}

void expect_traps(Harness &h, const std::string &name, size_t prog,
                  const std::vector<std::pair<unsigned, uint64_t>> &expected) {
  auto seen = traps_of(h, prog);
  h.checker.expect(seen == expected, h.cycle(),
                   name + " (program index " + std::to_string(prog) + "): took " +
                       trap_list(seen) + ", expected " + trap_list(expected));
}

// Mask bit of one element in a v0 image
bool mask_bit(const std::vector<uint8_t> &mask, unsigned element) {
  return (mask[element / 8] >> (element % 8)) & 1;
}

// ----------------------------------------------------------------------------
// Indexed stores at every index EEW, SEW and LMUL
// ----------------------------------------------------------------------------

struct IndexPoint {
  unsigned eew  = 8;
  unsigned sew  = 8;
  int      lmul = 0;
  Mop      mop  = INDEX_ORD;

  int emul() const {
    return lmul + int(__builtin_ctz(eew)) - int(__builtin_ctz(sew));
  }
  bool legal() const { return emul() >= -3 && emul() <= 3; }
  std::string name() const {
    static const char *const kLmul[] = {"1/8", "1/4", "1/2", "1", "2", "4", "8"};
    return std::string(mop == INDEX_ORD ? "vsoxei" : "vsuxei") + std::to_string(eew) + ".v SEW " +
           std::to_string(sew) + " LMUL " + kLmul[lmul + 3];
  }
};

// Aligned group of regs registers clear of the registers in taken
unsigned pick_group(Rng &rng, unsigned regs, uint32_t taken) {
  std::vector<unsigned> choices;
  for (unsigned reg = 0; reg + regs <= 32; reg += regs) {
    uint32_t bits = uint32_t(((1ull << regs) - 1) << reg);
    if (!(bits & taken)) choices.push_back(reg);
  }
  return choices.empty() ? 0 : choices[rng.below(choices.size())];
}

uint32_t group_bits(unsigned reg, unsigned regs) {
  return uint32_t(((1ull << regs) - 1) << reg);
}

// Appends the mask load, fresh data and index groups, the index clamp and
// the store of one point. Returns the program index of the store.
size_t push_indexed_store(Harness &h, const IndexPoint &point, bool masked) {
  Rng     &rng        = h.rng;
  unsigned data_regs  = 1u << std::max(point.lmul, 0);
  unsigned index_regs = point.legal() ? 1u << std::max(point.emul(), 0) : 8;
  unsigned data       = pick_group(rng, data_regs, 1);
  unsigned index      = pick_group(rng, index_regs, 1 | group_bits(data, data_regs));

  // Mask, data and indices
  if (masked)
    h.program.push_back({make(load(8, 0, 10, UNIT, kLumopMask), 8, 3, 512, false, false,
                              kMasks + 64 * rng.below(63))});
  h.program.push_back({make(load_whole(8, data, 10, data_regs), 8, 0, 0, false, false,
                            kSources + 64 * rng.below(248))});
  h.program.push_back({make(load_whole(8, index, 10, index_regs), 8, 0, 0, false, false,
                            kSources + 64 * rng.below(248))});
  if (point.legal()) {
    uint64_t clamp = point.eew == 8 ? 0xff : 0x3fff;
    if (point.eew > 8 && rng.chance(0.5)) clamp &= ~uint64_t(point.sew / 8 - 1);
    ncv::Request masking = make(opv(0x09, IVX, index, index, 12), point.eew, point.emul(), 0,
                                false, false, clamp);
    masking.vl = ncv::vlmax(masking.vtype);
    h.program.push_back({masking});
  }

  // A masked store always has a tail, an unmasked one half of the time
  ncv::Request r = make(store(point.eew, data, 10, point.mop, index, !masked), point.sew,
                        point.lmul, 0, rng.chance(0.5), rng.chance(0.5));
  unsigned vlmax = ncv::vlmax(r.vtype);
  r.vl           = (!masked && rng.chance(0.5)) ? vlmax : rng.range(1, vlmax - 1);
  if (rng.chance(0.2) && r.vl > 1) r.vstart = rng.below(r.vl);
  uint64_t region = rng.chance(0.25) ? kHuge : kData;
  r.rs1           = region + 0x7000 + rng.below(0x2000);
  if (h.verbose)
    std::printf("program %zu: %s insn %08x base %llx vl %llu vstart %llu masked %d\n",
                h.program.size(), point.name().c_str(), r.insn, (unsigned long long)r.rs1,
                (unsigned long long)r.vl, (unsigned long long)r.vstart, int(masked));
  h.program.push_back({r});
  return h.program.size() - 1;
}

}  // namespace

// Ordered and unordered indexed stores at every index EEW against every SEW
// and LMUL, twice per point: masked with a tail, and unmasked. Memory is
// drained and compared with the model after every store. Points whose index
// EMUL lies outside 1/8 to 8 must complete with cause 2.
bool test_store_index_matrix(Harness &h) {
  memory_map(h, 0);
  h.preload(kData, random_bytes(h, kDataBytes));
  h.preload(kHuge, random_bytes(h, kDataBytes / 2));
  h.preload(kMasks, random_bytes(h, 4096));
  h.preload(kSources, random_bytes(h, 16384));
  h.max_cycles = 2000000;

  std::vector<IndexPoint> points;
  for (unsigned eew = 8; eew <= 64; eew *= 2)
    for (unsigned sew = 8; sew <= 64; sew *= 2)
      for (int lmul = -3; lmul <= 3; lmul++) {
        if (lmul < 0 && sew > (64u >> -lmul)) continue;
        for (Mop mop : {INDEX_ORD, INDEX_UNORD}) points.push_back({eew, sew, lmul, mop});
      }

  std::set<size_t> legal_stores;
  std::set<size_t> executed;
  h.after_commit = [&](size_t prog, const ncv::Completion &) {
    if (legal_stores.count(prog)) executed.insert(prog);
  };
  if (!start(h)) return false;

  unsigned legal   = 0;
  unsigned illegal = 0;
  for (const IndexPoint &point : points) {
    for (unsigned pass = 0; pass < (point.legal() ? 2u : 1u); pass++) {
      size_t prog = push_indexed_store(h, point, pass == 0);
      if (point.legal()) legal_stores.insert(prog);
      h.run_until_done();
      if (!h.checker.failed()) h.final_checks();
      if (point.legal()) {
        legal++;
        expect_traps(h, point.name(), prog, {});
      } else {
        illegal++;
        expect_traps(h, point.name() + ", index EMUL " + std::to_string(point.emul()), prog,
                     {{ncv::CAUSE_ILLEGAL_INSN, 0}});
      }
      if (h.checker.failed()) {
        std::printf("stopped at %s, pass %u\n", point.name().c_str(), pass);
        return false;
      }
    }
  }
  std::printf("%u legal indexed stores (%zu committed whole), %u with an illegal index EMUL\n",
              legal, executed.size(), illegal);
  h.checker.expect(executed.size() == legal_stores.size(), h.cycle(),
                   std::to_string(legal_stores.size() - executed.size()) +
                       " legal stores did not commit without a trap");
  h.expect_forms_executed({"ordered indexed store", "unordered indexed store"});
  return !h.checker.failed();
}

namespace {

// ----------------------------------------------------------------------------
// Address fault and poisoned data at one element
// ----------------------------------------------------------------------------

// Flips two bits of the one register file word holding value
bool poison_word(Harness &h, VrfMacros &vrf, uint64_t value) {
  struct Location {
    unsigned preg;
    unsigned beat;
    unsigned lane;
  };
  std::vector<Location> found;
  for (unsigned preg = 0; preg < VrfMacros::kPregs; preg++)
    for (unsigned beat = 0; beat < VrfMacros::kBeats; beat++)
      for (unsigned lane = 0; lane < VrfMacros::kLanes; lane++)
        if (vrf.read(preg, beat, lane).data == value) found.push_back({preg, beat, lane});
  h.checker.expect(found.size() == 1, h.cycle(),
                   "poison target found " + std::to_string(found.size()) + " times");
  if (found.size() != 1) return false;
  auto [first, second] = uncorrectable_pair(h.rng, VrfMacros::kWordBits);
  vrf.flip(found[0].preg, found[0].beat, found[0].lane, first);
  vrf.flip(found[0].preg, found[0].beat, found[0].lane, second);
  return true;
}

struct PoisonCase {
  std::string                                name;
  size_t                                     prog = 0;
  std::vector<std::pair<unsigned, uint64_t>> traps;
};

}  // namespace

// Stores whose faulting element also reads a poisoned data word. The
// address fault must be reported first (cause 15 or 7 at the element), and
// the restart from that element must then trap with cause 19 there, with
// only the elements below it written. Two controls place the fault above
// and below the poisoned element.
bool test_poison_store_fault(Harness &h) {
  constexpr unsigned kCaseCount = 10;
  VrfMacros   vrf;
  std::string error = vrf.open();
  if (!error.empty()) {
    h.checker.fail(0, error);
    return false;
  }
  memory_map(h, kCaseCount);
  h.preload(kCases, random_bytes(h, kCaseCount * kCaseBytes));
  if (!start(h)) return false;
  h.apb_write(NCV_RAS_IRQ_ENABLE_OFFSET, NCV_RAS_CLASS_MASK);

  // Register images of unique words, loaded at SEW 64
  std::set<uint64_t> used;
  auto image = [&](unsigned reg, std::vector<uint64_t> *words) {
    std::vector<uint8_t> bytes(64);
    for (unsigned k = 0; k < 8; k++) {
      uint64_t value = 0;
      do value = h.rng.next() | (1ull << 63);
      while (!used.insert(value).second);
      if (words) words->push_back(value);
      for (unsigned b = 0; b < 8; b++) bytes[8 * k + b] = uint8_t(value >> (8 * b));
    }
    uint64_t address = kTables + 64 * reg;
    h.preload(address, bytes);
    h.program.push_back({make(load(64, reg, 10), 64, 0, 8, false, false, address)});
  };
  auto offsets_image = [&](unsigned reg, const std::vector<uint64_t> &offsets) {
    std::vector<uint8_t> bytes(64);
    for (unsigned k = 0; k < 8; k++)
      for (unsigned b = 0; b < 8; b++) bytes[8 * k + b] = uint8_t(offsets[k] >> (8 * b));
    uint64_t address = kTables + 64 * reg;
    h.preload(address, bytes);
    h.program.push_back({make(load(64, reg, 10), 64, 0, 8, false, false, address)});
  };

  // Data registers v1 to v13, indices v16 and v17, mask v0
  std::vector<std::vector<uint64_t>> words(14);
  for (unsigned reg = 1; reg <= 13; reg++) image(reg, &words[reg]);

  // Index vectors: element e alone on page 1 of its region, the others in
  // their own 8-byte slots of page 0
  auto scatter_offsets = [&](unsigned element) {
    std::vector<uint64_t> offsets(8);
    std::vector<unsigned> slots;
    while (slots.size() < 8) {
      unsigned slot = unsigned(h.rng.below(500));
      if (std::find(slots.begin(), slots.end(), slot) == slots.end()) slots.push_back(slot);
    }
    for (unsigned k = 0; k < 8; k++) offsets[k] = 8ull * slots[k];
    offsets[element] = 4096 + 8 * h.rng.below(500);
    return offsets;
  };
  unsigned ordered_element   = unsigned(h.rng.range(1, 7));
  unsigned unordered_element = unsigned(h.rng.range(0, 7));
  offsets_image(16, scatter_offsets(ordered_element));
  offsets_image(17, scatter_offsets(unordered_element));

  // Mask of the vse32 case: every element active except the even element
  // that shares the poisoned word
  unsigned             pair = unsigned(h.rng.range(0, 6));
  std::vector<uint8_t> mask(64, 0xff);
  mask[(2 * pair) / 8] &= uint8_t(~(1u << ((2 * pair) % 8)));
  h.preload(kMasks, mask);
  h.program.push_back({make(load(8, 0, 10, UNIT, kLumopMask), 8, 3, 512, false, false, kMasks)});

  h.run_until_done();
  for (unsigned k = 0; k < 8; k++) h.step();
  if (h.checker.failed()) return false;

  std::vector<PoisonCase> cases;
  auto region = [&](unsigned number) { return kCases + kCaseBytes * number; };
  auto push   = [&](const std::string &name, const ncv::Request &r, uint64_t poisoned,
                  std::vector<std::pair<unsigned, uint64_t>> traps) {
    PoisonCase c;
    c.name  = name;
    c.prog  = h.program.size();
    c.traps = traps;
    h.hw_error_at[c.prog] = poisoned;
    h.hw_error_data.insert(c.prog);
    h.program.push_back({r});
    cases.push_back(c);
  };
  auto poison = [&](unsigned reg, unsigned word) { return poison_word(h, vrf, words[reg][word]); };
  const unsigned kPage   = ncv::CAUSE_STORE_PAGE_FAULT;
  const unsigned kAccess = ncv::CAUSE_STORE_ACCESS;
  const unsigned kHw     = ncv::CAUSE_HARDWARE_ERROR;
  bool           flipped = true;

  // vse64.v with element e opening a faulting page, page and access fault
  for (unsigned kind = 1; kind <= 2; kind++) {
    unsigned number  = kind - 1;
    unsigned element = unsigned(h.rng.range(1, 7));
    unsigned reg     = kind;
    h.pages.set_fault(region(number) + 4096, kind);
    flipped = flipped && poison(reg, element);
    push(std::string("vse64.v, ") + (kind == 1 ? "page" : "access") +
             " fault and poison at element " + std::to_string(element),
         make(store(64, reg, 10), 64, 0, 8, false, false, region(number) + 4096 - 8 * element),
         element, {{kind == 1 ? kPage : kAccess, element}, {kHw, element}});
  }

  // Masked vse32.v: odd element 2p + 1 opens the faulting page, and the even
  // element that shares its word is inactive
  {
    unsigned element = 2 * pair + 1;
    h.pages.set_fault(region(2) + 4096, 1);
    flipped = flipped && poison(3, pair);
    push("masked vse32.v, page fault and poison at element " + std::to_string(element) +
             ", element " + std::to_string(element - 1) + " inactive",
         make(store(32, 3, 10, UNIT, 0, false), 32, 0, 16, false, false,
              region(2) + 4096 - 4 * element),
         element, {{kPage, element}, {kHw, element}});
  }

  // Ordered and unordered scatters with element e alone on the faulting page
  h.pages.set_fault(region(3) + 4096, 1);
  flipped = flipped && poison(4, ordered_element);
  push("vsoxei64.v, page fault and poison at element " + std::to_string(ordered_element),
       make(store(64, 4, 10, INDEX_ORD, 16), 64, 0, 8, false, false, region(3)), ordered_element,
       {{kPage, ordered_element}, {kHw, ordered_element}});
  h.pages.set_fault(region(4) + 4096, 2);
  flipped = flipped && poison(5, unordered_element);
  push("vsuxei64.v, access fault and poison at element " + std::to_string(unordered_element),
       make(store(64, 5, 10, INDEX_UNORD, 17), 64, 0, 8, false, false, region(4)),
       unordered_element, {{kAccess, unordered_element}, {kHw, unordered_element}});

  // vsse64.v with element k on page k, page e faulting
  {
    unsigned element = unsigned(h.rng.range(1, 7));
    h.pages.set_fault(region(5) + 4096 * element, 1);
    flipped = flipped && poison(6, element);
    push("vsse64.v, page fault and poison at element " + std::to_string(element),
         make(store(64, 6, 10, STRIDED, 11), 64, 0, 8, false, false, region(5) + 8 * h.rng.below(4),
              4096 + 64),
         element, {{kPage, element}, {kHw, element}});
  }

  // vsseg2e64.v with field 0 of segment e ending page 0 and field 1 opening
  // the faulting page, poison in field 0 and then in field 1
  for (unsigned field = 0; field < 2; field++) {
    unsigned number  = 6 + field;
    unsigned element = unsigned(h.rng.range(1, 7));
    unsigned reg     = 8 + 2 * field;
    h.pages.set_fault(region(number) + 4096, 1);
    flipped = flipped && poison(reg + field, element);
    push("vsseg2e64.v, page fault in field 1 and poison in field " + std::to_string(field) +
             " of segment " + std::to_string(element),
         make(store(64, reg, 10, UNIT, 0, true, 2), 64, 0, 8, false, false,
              region(number) + 4096 - 16 * element - 8),
         element, {{kPage, element}, {kHw, element}});
  }

  // Controls: the fault one element above the poison, and below it
  {
    unsigned element = unsigned(h.rng.range(1, 6));
    h.pages.set_fault(region(8) + 4096, 1);
    flipped = flipped && poison(12, element);
    push("vse64.v, poison at element " + std::to_string(element) + ", page fault at " +
             std::to_string(element + 1),
         make(store(64, 12, 10), 64, 0, 8, false, false, region(8) + 4096 - 8 * (element + 1)),
         element, {{kHw, element}});
  }
  {
    unsigned fault   = unsigned(h.rng.range(1, 6));
    unsigned element = unsigned(h.rng.range(fault + 1, 7));
    h.pages.set_fault(region(9) + 4096, 1);
    flipped = flipped && poison(13, element);
    push("vse64.v, page fault at element " + std::to_string(fault) + ", poison at " +
             std::to_string(element),
         make(store(64, 13, 10), 64, 0, 8, false, false, region(9) + 4096 - 8 * fault), element,
         {{kPage, fault}, {kHw, element}});
  }
  if (!flipped) return false;

  h.run_until_done();
  h.expect_forms_executed({"unit-stride store", "ordered indexed store", "unordered indexed store",
                           "strided store", "unit-stride segment store"});
  for (const PoisonCase &c : cases) expect_traps(h, c.name, c.prog, c.traps);
  if (h.checker.failed()) return false;

  for (unsigned k = 0; k < 4; k++) h.step();
  uint32_t ue = h.apb_read(NCV_RAS_COUNT_OFFSET(NCV_RAS_CLASS_VRF_UE));
  std::printf("%zu cases, %zu traps, VRF_UE count %u\n", cases.size(), h.traps.size(), ue);
  h.checker.expect(ue >= cases.size(), h.cycle(),
                   "VRF_UE count " + std::to_string(ue) + ", expected at least " +
                       std::to_string(cases.size()));
  h.apb_write(NCV_RAS_IRQ_STATUS_OFFSET, NCV_RAS_CLASS_MASK);
  h.apb_write(NCV_RAS_LOG_STATUS_OFFSET, NCV_RAS_LOG_VALID);
  h.step();
  h.final_checks();
  return !h.checker.failed();
}

namespace {

// ----------------------------------------------------------------------------
// Segments that fault partway
// ----------------------------------------------------------------------------

// Byte layout of one segment access: address of field f of segment s
struct SegmentLayout {
  unsigned              nf     = 2;
  unsigned              bytes  = 1;  // per field
  uint64_t              base   = 0;
  int64_t               stride = 0;
  Mop                   mop    = UNIT;
  std::vector<uint64_t> offsets;

  uint64_t address(unsigned segment, unsigned field) const {
    uint64_t start = 0;
    switch (mop) {
      case UNIT: start = base + uint64_t(segment) * nf * bytes; break;
      case STRIDED: start = base + uint64_t(int64_t(segment) * stride); break;
      default: start = base + offsets[segment]; break;
    }
    return start + uint64_t(field) * bytes;
  }
};

// A cut inside a segment of size bytes: at a field boundary above field 0,
// or inside a field when straddle is set and the fields are wider than a byte
unsigned pick_cut(Rng &rng, unsigned nf, unsigned bytes, bool straddle) {
  if (straddle && bytes > 1) {
    unsigned field = unsigned(rng.below(nf));
    return field * bytes + unsigned(rng.range(1, bytes - 1));
  }
  return bytes * unsigned(rng.range(1, nf - 1));
}

// An LMUL from 1/2 to 4 that holds nf fields in eight registers
int pick_lmul(Rng &rng, unsigned nf, unsigned sew) {
  std::vector<int> choices;
  for (int lmul = -1; lmul <= 2; lmul++) {
    if (lmul < 0 && sew > (64u >> -lmul)) continue;
    if (nf * (1u << std::max(lmul, 0)) <= 8) choices.push_back(lmul);
  }
  return choices[rng.below(choices.size())];
}

struct SegmentCase {
  std::string          name;
  size_t               prog    = 0;
  bool                 store   = false;
  unsigned             cause   = 0;
  unsigned             segment = 0;
  uint64_t             vl      = 0;
  unsigned             lmul_regs = 1;
  unsigned             vlmax   = 0;
  bool                 masked  = false;
  bool                 vma     = false;
  std::vector<uint8_t> mask;
  SegmentLayout        layout;
  uint64_t             dump    = 0;
};

}  // namespace

// Segment accesses whose first fault lies inside segment i, at a later field
// or inside a field that crosses onto the faulting page. Interface section 4
// fixes the outcome, and the test computes it from the case itself, besides
// the model's comparison in the harness. A store must trap at segment i and
// write every field of the segments below it and no byte of segment i or
// above, which is read from the bus before the restart may commit. A load
// must trap at segment i, or a fault-only-first load trim vl to i, having
// loaded the segments below i and kept the old value of every field of
// every element from i on, tail included. The host does not restart these
// loads, so their destination is stored as the trap left it.
bool test_segment_fault_partway(Harness &h) {
  constexpr unsigned kStoreCases = 16;
  constexpr unsigned kLoadCases  = 16;
  constexpr unsigned kFirstCases = 8;
  constexpr unsigned kCaseCount  = kStoreCases + kLoadCases + kFirstCases;
  memory_map(h, kCaseCount);
  h.max_cycles = 2000000;
  std::vector<uint8_t> case_bytes = random_bytes(h, kCaseCount * kCaseBytes);
  h.preload(kCases, case_bytes);
  std::vector<uint8_t> store_data = random_bytes(h, 512);
  std::vector<uint8_t> load_old   = random_bytes(h, 512);
  std::vector<uint8_t> masks      = random_bytes(h, 4096);
  h.preload(kSources, store_data);
  h.preload(kSources + 512, load_old);
  h.preload(kMasks, masks);
  if (!start(h)) return false;

  // Store data in v8 to v15
  h.program.push_back({make(load_whole(8, 8, 10, 8), 8, 0, 0, false, false, kSources)});
  h.run_until_done();
  if (h.checker.failed()) return false;

  auto     original  = [&](uint64_t vaddr) { return case_bytes[vaddr - kCases]; };
  uint64_t dump_next = kDump;
  unsigned counts[3] = {0, 0, 0};

  for (unsigned number = 0; number < kCaseCount && !h.checker.failed(); number++) {
    static const Mop kMops[] = {UNIT, STRIDED, INDEX_ORD, INDEX_UNORD};
    Rng        &rng    = h.rng;
    SegmentCase c;
    unsigned    group  = number < kStoreCases ? 0 : number < kStoreCases + kLoadCases ? 1 : 2;
    unsigned    within = number - (group > 0 ? kStoreCases : 0) - (group > 1 ? kLoadCases : 0);
    uint64_t    region = kCases + kCaseBytes * number;
    uint64_t    page   = region + 4096;
    c.store            = group == 0;
    bool     first     = group == 2;
    unsigned kind      = 1 + (within % 2);
    bool     straddle  = (within / 2) % 2 == 1;
    Mop      mop       = first ? UNIT : kMops[(within / 4) % 4];
    bool     indexed   = mop == INDEX_ORD || mop == INDEX_UNORD;
    unsigned eew       = 8u << rng.below(4);
    unsigned nf        = unsigned(rng.range(2, 8));
    unsigned index_eew = 16u << rng.below(3);
    c.layout.nf        = nf;
    c.layout.bytes     = eew / 8;
    c.layout.mop       = mop;
    int lmul           = pick_lmul(rng, nf, eew);
    c.lmul_regs        = 1u << std::max(lmul, 0);
    ncv::Vtype vtype   = ncv::Vtype::make(eew, lmul, rng.chance(0.5), rng.chance(0.5));
    c.vlmax            = ncv::vlmax(vtype);
    c.masked           = rng.chance(0.5);
    c.vma              = vtype.vma();
    unsigned segment_bytes = nf * eew / 8;

    // Segment i opens cut bytes below the faulting page
    unsigned cut = pick_cut(rng, nf, eew / 8, straddle);
    if (mop == STRIDED) c.layout.stride = int64_t(segment_bytes + 8 * rng.below(8));
    uint64_t pitch = mop == STRIDED ? uint64_t(c.layout.stride) : segment_bytes;
    uint64_t room  = indexed ? 62 : (4096 - cut) / pitch;
    uint64_t top   = indexed ? std::min<uint64_t>(c.vlmax, 63) : c.vlmax;
    c.segment      = unsigned(rng.range(1, std::min<uint64_t>(room, top - 1)));
    c.vl           = rng.range(c.segment + 1, top);
    switch (mop) {
      case UNIT: c.layout.base = page - cut - uint64_t(c.segment) * segment_bytes; break;
      case STRIDED: c.layout.base = page - cut - uint64_t(c.segment) * pitch; break;
      default: {
        // Segments below vl in their own 64-byte slots of page 0, the tail
        // on slot 0
        c.layout.base = region;
        std::vector<unsigned> slots(63);
        for (unsigned k = 0; k < 63; k++) slots[k] = k;
        for (unsigned k = 63; k > 1; k--) std::swap(slots[k - 1], slots[rng.below(k)]);
        c.layout.offsets.assign(c.vlmax, 0);
        for (unsigned s = 0; s < c.vl; s++) c.layout.offsets[s] = 64ull * slots[s];
        c.layout.offsets[c.segment] = 4096 - cut;
        break;
      }
    }

    // Mask from the table, with segment i active
    uint64_t mask_at = kMasks + 64 * rng.below(63);
    c.mask.assign(masks.begin() + (mask_at - kMasks), masks.begin() + (mask_at - kMasks) + 64);
    if (c.masked) {
      c.mask[c.segment / 8] |= uint8_t(1u << (c.segment % 8));
      h.preload(mask_at, c.mask);
      h.program.push_back(
          {make(load(8, 0, 10, UNIT, kLumopMask), 8, 3, 512, false, false, mask_at)});
    }

    // Index group in v16 at EMUL index_eew / eew times LMUL
    if (indexed) {
      int emul = lmul + int(__builtin_ctz(index_eew)) - int(__builtin_ctz(eew));
      while (emul > 3) {
        index_eew /= 2;
        emul--;
      }
      std::vector<uint8_t> table(512, 0);
      for (unsigned s = 0; s < c.vlmax; s++)
        for (unsigned b = 0; b < index_eew / 8; b++)
          table[s * index_eew / 8 + b] = uint8_t(c.layout.offsets[s] >> (8 * b));
      uint64_t table_at = kTables + 0x1000;
      h.preload(table_at, table);
      ncv::Request index = make(load(index_eew, 16, 10), index_eew, emul, 0, false, false,
                                table_at);
      index.vl = ncv::vlmax(index.vtype);
      h.program.push_back({index});
    }

    // Load destinations from v24 on, reloaded with known bytes first
    unsigned reg = c.store ? 8 : 24;
    if (!c.store)
      h.program.push_back({make(load_whole(8, 24, 10, 8), 8, 0, 0, false, false, kSources + 512)});

    unsigned width = indexed ? index_eew : eew;
    unsigned field = indexed ? 16 : mop == STRIDED ? 11 : first ? kLumopFirst : 0;
    uint32_t insn  = c.store ? store(width, reg, 10, mop, field, !c.masked, nf)
                             : load(width, reg, 10, mop, field, !c.masked, nf);
    ncv::Request r = make(insn, eew, lmul, c.vl, vtype.vta(), vtype.vma(), c.layout.base,
                          uint64_t(c.layout.stride));
    c.prog = h.program.size();
    if (c.store) c.cause = kind == 1 ? ncv::CAUSE_STORE_PAGE_FAULT : ncv::CAUSE_STORE_ACCESS;
    else if (!first) c.cause = kind == 1 ? ncv::CAUSE_LOAD_PAGE_FAULT : ncv::CAUSE_LOAD_ACCESS;
    if (!c.store && !first) h.no_restart.insert(c.prog);

    static const char *const kLmul[]  = {"1/2", "1", "2", "4"};
    static const char *const kNames[] = {"seg", "uxseg", "sseg", "oxseg"};
    c.name = std::string(c.store ? "vs" : "vl") + kNames[mop] + std::to_string(nf) +
             (indexed ? "ei" : "e") + std::to_string(width) + (first ? "ff.v" : ".v") +
             (c.masked ? " masked" : "") + " at SEW " + std::to_string(eew) + " LMUL " +
             kLmul[lmul + 1] + ", vl " + std::to_string(c.vl) + ", " +
             (kind == 1 ? "page" : "access") + " fault at byte " + std::to_string(cut) +
             " of segment " + std::to_string(c.segment);
    ncv::Decoded d = ncv::decode(r.insn, r.vtype);
    h.checker.expect(d.legal, h.cycle(), c.name + ": drawn encoding is illegal, " + d.reason);
    h.pages.set_fault(page, kind);
    h.program.push_back({r});
    std::printf("case %u: %s\n", number, c.name.c_str());

    if (c.store) {
      // Hold commits once the trap is taken, so the restart cannot write
      // before the bus is read
      uint64_t limit = h.cycle() + 50000;
      while (traps_of(h, c.prog).empty() && h.cycle() < limit && !h.checker.failed()) h.step();
      h.hold_commits = true;
      uint64_t idle  = 0;
      while (idle < 200 && h.cycle() < limit && !h.checker.failed()) {
        h.step();
        idle = h.mem_idle() ? idle + 1 : 0;
      }
      h.checker.expect(idle >= 200, h.cycle(), c.name + ": memory not idle after the trap");
      expect_traps(h, c.name, c.prog, {{c.cause, c.segment}});

      // Segments below i written where active, nothing of i and above
      unsigned wrong = 0;
      for (unsigned s = 0; s < c.vl; s++)
        for (unsigned f = 0; f < nf; f++) {
          uint64_t             address = c.layout.address(s, f);
          std::vector<uint8_t> seen    = bus_bytes(h, address, c.layout.bytes);
          bool written = s < c.segment && (!c.masked || mask_bit(c.mask, s));
          for (unsigned b = 0; b < c.layout.bytes; b++) {
            uint8_t value = written ? store_data[64 * c.lmul_regs * f + s * c.layout.bytes + b]
                                    : original(address + b);
            if (seen[b] != value && wrong++ < 4)
              h.checker.fail(h.cycle(), c.name + ": segment " + std::to_string(s) + " field " +
                                            std::to_string(f) + " byte " + std::to_string(b) +
                                            " holds " + std::to_string(seen[b]) + ", expected " +
                                            std::to_string(value) +
                                            (written ? " (written)" : " (unwritten)"));
          }
        }
      h.hold_commits = false;
    } else {
      c.dump = dump_next;
      h.program.push_back({make(store_whole(24, 10, 8), 8, 0, 0, false, false, c.dump)});
      dump_next += 512;
    }
    h.run_until_done();
    if (!h.checker.failed()) h.final_checks();
    counts[group]++;
    if (c.store) continue;
    expect_traps(h, c.name, c.prog, {{c.cause, c.segment}});

    // Below i: loaded where active, agnostic or old where inactive. From i
    // on every field keeps its old bytes.
    std::vector<uint8_t> seen  = bus_bytes(h, c.dump, 512);
    unsigned             wrong = 0;
    for (unsigned f = 0; f < nf; f++)
      for (unsigned s = 0; s < c.vlmax; s++) {
        bool     active  = !c.masked || mask_bit(c.mask, s);
        uint64_t address = c.layout.address(s, f);
        for (unsigned b = 0; b < c.layout.bytes; b++) {
          unsigned at       = 64 * c.lmul_regs * f + s * c.layout.bytes + b;
          uint8_t  expected = load_old[at];
          bool     either   = s < c.segment && !active && c.vma;
          if (s < c.segment && active) expected = original(address + b);
          bool good = seen[at] == expected || (either && seen[at] == 0xff);
          if (!good && wrong++ < 4)
            h.checker.fail(h.cycle(), c.name + ": field " + std::to_string(f) + " element " +
                                          std::to_string(s) + " byte " + std::to_string(b) +
                                          " holds " + std::to_string(seen[at]) + ", expected " +
                                          std::to_string(expected));
        }
      }
  }
  std::printf("%u stores and %u loads trapped inside a segment, %u fault-only-first loads "
              "trimmed\n",
              counts[0], counts[1], counts[2]);
  h.expect_forms_executed({"unit-stride segment store", "strided segment store",
                           "ordered indexed segment store", "unordered indexed segment store",
                           "unit-stride segment load", "strided segment load",
                           "ordered indexed segment load", "unordered indexed segment load",
                           "fault-only-first segment load"});
  return !h.checker.failed();
}

}  // namespace tb

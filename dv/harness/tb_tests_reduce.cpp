// ============================================================================
// tb_tests_reduce.cpp
// Directed reductions of ordering and gather faults
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "ncv_encode.h"
#include "tb_harness.h"
#include "tb_tests.h"

namespace tb {

using namespace ncv::enc;

namespace {

// ----------------------------------------------------------------------------
// Address map
// ----------------------------------------------------------------------------

constexpr uint64_t kData       = 0x80000000ull;   // 64 KiB of 512-byte case windows
constexpr uint64_t kDataPhys   = 0x1280000000ull;
constexpr uint64_t kDataBytes  = 64 * 1024;
constexpr uint64_t kWindow     = 512;
constexpr unsigned kWindows    = 120;
constexpr uint64_t kTables     = 0x81000000ull;   // mask and index vectors, never stored to
constexpr uint64_t kFiller     = 0x82000000ull;   // read by the filler loads
constexpr uint64_t kFillerPhys = 0x1300000000ull;
constexpr uint64_t kDump       = 0x98000000ull;   // one 256-byte slot per case
constexpr uint64_t kGather     = 0x84000000ull;   // 24 KiB read by the gathers
constexpr uint64_t kGatherPhys = 0x1400000000ull;
constexpr uint64_t kGatherSpan = 0x6000;
constexpr uint64_t kIndexes    = 0x86000000ull;   // 512 random bytes per gather
constexpr uint64_t kDumpBytes  = 1ull << 20;

std::vector<uint8_t> random_bytes(Harness &h, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (auto &byte : bytes) byte = uint8_t(h.rng.next());
  return bytes;
}

// ----------------------------------------------------------------------------
// Store and load forms
// ----------------------------------------------------------------------------

// Store data sits in v8..v11, the store's index vector in v4..v7, the
// load's index vector in v24..v25 and every load writes inside v16..v19
constexpr unsigned kStoreData  = 8;
constexpr unsigned kStoreIndex = 4;
constexpr unsigned kLoadDest   = 16;
constexpr unsigned kLoadIndex  = 24;

enum StoreForm : unsigned {
  kUnitSegmentStore,
  kIndexedSegmentStore,
  kStridedStore,
  kUnitStore,
  kStoreForms,
};

enum LoadForm : unsigned {
  kUnitLoad,
  kWholeLoad,
  kStridedLoad,
  kUnitSegmentLoad,
  kFirstLoad,
  kIndexedLoad,
  kLoadForms,
};

const char *const kStoreNames[] = {"vsseg4e8.v", "vsuxseg4ei32.v", "vsse8.v", "vse32.v"};
const char *const kLoadNames[]  = {"vle64.v", "vl4re8.v", "vlse16.v",
                                   "vlseg3e8.v", "vle64ff.v", "vluxei16.v"};

constexpr unsigned kStoreSegments = 24;  // vsuxseg4ei32 segments, 5 bytes apart
constexpr uint64_t kStoreStride   = 10;
constexpr uint64_t kLoadStride    = 6;

// Bytes from the store's base to one past its last byte
uint64_t store_span(unsigned form) {
  switch (form) {
    case kUnitSegmentStore: return 4 * 40;
    case kIndexedSegmentStore: return 5 * (kStoreSegments - 1) + 4;
    case kStridedStore: return kStoreStride * 14 + 1;
    default: return 4 * 32;
  }
}

unsigned store_alignment(unsigned form) { return form == kUnitStore ? 4 : 1; }
unsigned load_alignment(unsigned form) {
  return form == kUnitLoad || form == kFirstLoad ? 8 : form == kStridedLoad ? 2 : 1;
}

ncv::Request store_request(unsigned form, bool vm, uint64_t base) {
  switch (form) {
    case kUnitSegmentStore:
      return make(store(8, kStoreData, 10, UNIT, 0, vm, 4), 8, 0, 40, false, false, base);
    case kIndexedSegmentStore:
      return make(store(32, kStoreData, 10, INDEX_UNORD, kStoreIndex, vm, 4), 8, 0,
                  kStoreSegments, false, false, base);
    case kStridedStore:
      return make(store(8, kStoreData, 10, STRIDED, 11, vm), 8, 0, 15, false, false, base,
                  kStoreStride);
    default: return make(store(32, kStoreData, 10, UNIT, 0, vm), 32, 1, 32, false, false, base);
  }
}

ncv::Request load_request(unsigned form, bool vm, uint64_t base) {
  switch (form) {
    case kUnitLoad:
      return make(load(64, kLoadDest, 10, UNIT, 0, vm), 64, 1, 16, false, false, base);
    case kWholeLoad: return make(load_whole(8, kLoadDest, 10, 4), 64, 0, 0, false, false, base);
    case kStridedLoad:
      return make(load(16, kLoadDest, 10, STRIDED, 11, vm), 16, 0, 24, false, false, base,
                  kLoadStride);
    case kUnitSegmentLoad:
      return make(load(8, kLoadDest, 10, UNIT, 0, vm, 3), 8, 0, 40, false, false, base);
    case kFirstLoad: return make(load_ff(64, kLoadDest, 10, vm), 64, 0, 8, false, false, base);
    default:
      return make(load(16, kLoadDest, 10, INDEX_UNORD, kLoadIndex, vm), 8, 0, 32, false, false,
                  base);
  }
}

// Load base against the store's: starting below it, over its last eight
// bytes, and in its middle
constexpr unsigned kPlaces = 3;

uint64_t load_base(unsigned place, unsigned form, uint64_t store_base, uint64_t span) {
  uint64_t base = place == 0 ? store_base - 0x21 : place == 1 ? store_base + span - 8
                                                              : store_base + span / 2 + 3;
  return base & ~uint64_t(load_alignment(form) - 1);
}

// Instructions between the store and the load: vadd.vv on v28 and
// unit-stride loads of a separate page, alternately
const unsigned kGaps[] = {0, 1, 3, 6};

void push_filler(Harness &h, unsigned count) {
  for (unsigned k = 0; k < count; k++) {
    if (k % 2 == 0)
      h.program.push_back({make(opv(0x00, IVV, 28, 29, 30), 64, 0, 8)});
    else
      h.program.push_back({make(load(8, 20, 10), 8, 0, 64, false, false,
                                kFiller + 64 * h.rng.below(60))});
  }
}

}  // namespace

// ----------------------------------------------------------------------------
// Store followed by an overlapping load of another form
// ----------------------------------------------------------------------------

// Each case changes the store data, stores it in one of four forms and loads
// an overlapping range in one of six forms after 0 to 6 other instructions.
// AW and W are accepted one cycle in ten and reads answer fast, so a load
// that does not wait for the store's B response reads the old bytes, and the
// dump of its destination differs from the model's.
bool test_store_load_order(Harness &h) {
  h.pages.map(kData, kDataPhys, kDataBytes, PAGE_4K);
  h.pages.map(kTables, kTables, 4096, PAGE_4K);
  h.pages.map(kFiller, kFillerPhys, 4096, PAGE_4K);
  h.pages.map(kDump, kDump, kDumpBytes, PAGE_4K);
  h.preload(kData, random_bytes(h, kDataBytes));
  h.preload(kFiller, random_bytes(h, 4096));
  h.max_cycles = 2000000;

  h.axi.aw_ready    = 0.1;
  h.axi.w_ready     = 0.1;
  h.axi.b_gap       = 0.8;
  h.axi.ar_ready    = 1.0;
  h.axi.r_gap       = 0.0;
  h.axi.min_latency = 2;
  h.axi.max_latency = 12;

  // Mask, store index and load index vectors
  std::vector<uint8_t> mask = random_bytes(h, 64);
  std::vector<uint8_t> store_index(4 * kStoreSegments);
  for (unsigned k = 0; k < kStoreSegments; k++) {
    unsigned offset = 5 * ((k * 7) % kStoreSegments);
    for (unsigned b = 0; b < 4; b++) store_index[4 * k + b] = uint8_t(offset >> (8 * b));
  }
  std::vector<uint8_t> load_index(64);
  for (unsigned k = 0; k < 32; k++) {
    unsigned offset = unsigned(h.rng.below(200));
    load_index[2 * k]     = uint8_t(offset);
    load_index[2 * k + 1] = uint8_t(offset >> 8);
  }
  h.preload(kTables, mask);
  h.preload(kTables + 64, store_index);
  h.preload(kTables + 256, load_index);
  h.program.push_back({make(load(8, 0, 10, UNIT, kLumopMask), 8, 3, 512, false, false, kTables)});
  h.program.push_back({make(load(32, kStoreIndex, 10), 32, 2, kStoreSegments, false, false,
                            kTables + 64)});
  h.program.push_back({make(load(16, kLoadIndex, 10), 16, 1, 32, false, false, kTables + 256)});
  h.program.push_back({make(load_whole(8, kStoreData, 10, 4), 64, 0, 0, false, false, kData)});

  unsigned number = 0;
  for (unsigned store_form = 0; store_form < kStoreForms; store_form++)
    for (unsigned load_form = 0; load_form < kLoadForms; load_form++)
      for (unsigned place = 0; place < kPlaces; place++)
        for (unsigned gap : kGaps) {
          uint64_t window   = kData + kWindow * (number % kWindows);
          uint64_t span     = store_span(store_form);
          uint64_t align    = store_alignment(store_form);
          uint64_t base     = (window + 0x48 + h.rng.below(8)) & ~(align - 1);
          bool     store_vm = (number / 2) % 2 == 0;
          bool     load_vm  = number % 2 == 0;

          // New store data, so the old bytes of a reused window differ
          h.program.push_back({make(opv(0x00, IVX, kStoreData, kStoreData, 10), 8, 2, 256, false,
                                    false, h.rng.range(1, 255))});

          uint64_t     from = load_base(place, load_form, base, span);
          ncv::Request st   = store_request(store_form, store_vm, base);
          ncv::Request ld   = load_request(load_form, load_vm, from);
          if (h.verbose)
            std::printf("case %u: program %zu %s base %llx, %u between, program %zu %s base %llx\n",
                        number, h.program.size(), kStoreNames[store_form],
                        (unsigned long long)st.rs1, gap, h.program.size() + 1 + gap,
                        kLoadNames[load_form], (unsigned long long)ld.rs1);
          h.program.push_back({st});
          push_filler(h, gap);
          h.program.push_back({ld});
          h.program.push_back({make(store_whole(kLoadDest, 10, 4), 64, 0, 0, false, false,
                                    kDump + 256 * number)});
          number++;
        }

  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.run_until_done();
  if (!h.checker.failed()) h.final_checks();
  h.expect_forms_executed({"unit-stride segment store", "unordered indexed segment store",
                           "strided store", "unit-stride store", "unit-stride load",
                           "whole-register load", "strided load", "unit-stride segment load",
                           "fault-only-first load", "unordered indexed load"});
  return !h.checker.failed();
}

// ----------------------------------------------------------------------------
// Gathers with an index EEW wider than SEW
// ----------------------------------------------------------------------------

// Unordered and ordered gathers, plain and segment, at every index EEW, SEW
// and LMUL the rules allow, masked half of the time. The 24 KiB read sit on
// shuffled 4 KiB frames, each index is clamped below 16 KiB, and every
// destination group is dumped and compared with the model's.
bool test_gather_index_widths(Harness &h) {
  std::vector<uint64_t> frames(kGatherSpan / 4096);
  for (unsigned k = 0; k < frames.size(); k++) frames[k] = kGatherPhys + 2 * 4096ull * k;
  for (size_t k = frames.size(); k > 1; k--) std::swap(frames[k - 1], frames[h.rng.below(k)]);
  for (unsigned k = 0; k < frames.size(); k++)
    h.pages.map(kGather + 4096ull * k, frames[k], 4096, PAGE_4K);
  h.pages.map(kTables, kTables, 4096, PAGE_4K);
  h.pages.map(kIndexes, kIndexes, 1ull << 20, PAGE_4K);
  h.pages.map(kDump, kDump, kDumpBytes, PAGE_4K);
  h.preload(kGather, random_bytes(h, kGatherSpan));
  h.preload(kTables, random_bytes(h, 4096));
  h.max_cycles = 2000000;

  constexpr unsigned kDest  = 8;
  constexpr unsigned kIndex = 24;
  unsigned           count  = 0;
  for (unsigned attempt = 0; attempt < 4000 && count < 200; attempt++) {
    unsigned index_eew = 8u << h.rng.below(4);
    unsigned sew       = 8u << h.rng.below(4);
    int      lmul      = int(h.rng.range(0, 6)) - 3;
    unsigned nf        = h.rng.chance(0.5) ? 1 : unsigned(h.rng.range(2, 4));
    bool     vm        = h.rng.chance(0.5);
    Mop      mop       = h.rng.chance(0.5) ? INDEX_UNORD : INDEX_ORD;
    if (index_eew <= sew && h.rng.chance(0.8)) continue;

    ncv::Request r = make(load(index_eew, kDest, 10, mop, kIndex, vm, nf), sew, lmul, 0,
                          h.rng.chance(0.5), h.rng.chance(0.5));
    ncv::Decoded d = ncv::decode(r.insn, r.vtype);
    if (!d.legal || d.src2.regs > 8 || d.dst.regs * nf > 8) continue;
    unsigned vlmax = ncv::vlmax(r.vtype);
    r.vl           = h.rng.chance(0.3) ? vlmax : h.rng.range(1, vlmax);
    r.rs1          = kGather + h.rng.below(0x1800);

    // Fresh index bytes, clamped below 16 KiB at the index EEW
    uint64_t table = kIndexes + 512 * count;
    h.preload(table, random_bytes(h, 512));
    h.program.push_back({make(load_whole(8, kIndex, 10, 8), 8, 0, 0, false, false, table)});
    if (index_eew > 8) {
      ncv::Request clamp = make(opv(0x09, IVX, kIndex, kIndex, 12), index_eew, 3, 0, false, false,
                                0x3fff);
      clamp.vl           = ncv::vlmax(clamp.vtype);
      h.program.push_back({clamp});
    }
    if (!vm)
      h.program.push_back({make(load(8, 0, 10, UNIT, kLumopMask), 8, 3, 512, false, false,
                                kTables + 64 * h.rng.below(63))});
    if (h.verbose)
      std::printf("gather %u: program %zu %s insn %08x vtype %llx vl %llu base %llx\n", count,
                  h.program.size(), d.name.c_str(), r.insn, (unsigned long long)r.vtype.raw,
                  (unsigned long long)r.vl, (unsigned long long)r.rs1);
    h.program.push_back({r});
    h.program.push_back({make(store_whole(kDest, 10, 8), 64, 0, 0, false, false,
                              kDump + 512 * count)});
    count++;
  }
  h.checker.expect(count == 200, 0, "too few legal gathers drawn");

  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.run_until_done();
  if (!h.checker.failed()) h.final_checks();
  h.expect_forms_executed({"unordered indexed load", "ordered indexed load",
                           "unordered indexed segment load", "ordered indexed segment load"});
  return !h.checker.failed();
}

}  // namespace tb

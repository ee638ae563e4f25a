// ============================================================================
// tb_env.h
// Memory, MMU and bus models of the top-level testbench
// ============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "ncv_memory.h"
#include "ncv_model.h"

namespace tb {

// ----------------------------------------------------------------------------
// Random numbers and failure reporting
// ----------------------------------------------------------------------------

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint64_t below(uint64_t bound) { return bound ? next() % bound : 0; }
  uint64_t range(uint64_t low, uint64_t high) { return low + below(high - low + 1); }
  bool     chance(double probability) { return (next() >> 11) * (1.0 / 9007199254740992.0) < probability; }

 private:
  std::mt19937_64 engine_;
};

// Records the first failures and counts the rest
class Checker {
 public:
  void fail(uint64_t cycle, const std::string &what);
  void expect(bool condition, uint64_t cycle, const std::string &what) {
    checks++;
    if (!condition) fail(cycle, what);
  }
  bool     failed() const { return failures > 0; }
  uint64_t checks   = 0;
  uint64_t failures = 0;
};

// ----------------------------------------------------------------------------
// Page table of the MMU model
// ----------------------------------------------------------------------------

enum PageSize : unsigned { PAGE_4K = 0, PAGE_2M = 1, PAGE_1G = 2 };

struct PageEntry {
  uint64_t ppn    = 0;  // base physical page number of the page
  PageSize size   = PAGE_4K;
  bool     read   = true;
  bool     write  = true;
  unsigned fault  = 0;  // 0 none, 1 page fault, 2 access fault
};

class PageTable {
 public:
  static uint64_t page_bytes(PageSize size) {
    return size == PAGE_4K ? 4096ull : (size == PAGE_2M ? (2ull << 20) : (1ull << 30));
  }

  // Maps [vaddr, vaddr + bytes) onto paddr with pages of one size
  void map(uint64_t vaddr, uint64_t paddr, uint64_t bytes, PageSize size, bool read = true,
           bool write = true);
  void set_fault(uint64_t vaddr, unsigned fault);
  void set_permissions(uint64_t vaddr, bool read, bool write);

  // Finds the page holding vaddr, nullptr when unmapped
  const PageEntry *lookup(uint64_t vaddr, uint64_t *page_base = nullptr) const;
  PageEntry       *lookup_mut(uint64_t vaddr);

  // Translation as the unit must see it, 0 or the exception cause
  unsigned translate(uint64_t vaddr, bool store, uint64_t &paddr) const;

 private:
  std::map<uint64_t, PageEntry> pages_;  // keyed by virtual base address
};

// ----------------------------------------------------------------------------
// Physical memory with error blocks
// ----------------------------------------------------------------------------

class PhysMemory {
 public:
  uint8_t read8(uint64_t paddr) const;
  void    write8(uint64_t paddr, uint8_t value);
  bool    touched(uint64_t paddr) const { return bytes_.count(paddr) != 0; }
  const std::unordered_map<uint64_t, uint8_t> &contents() const { return bytes_; }

  // 32-byte blocks answering reads or writes with an error response
  std::map<uint64_t, unsigned> read_error_blocks;
  std::map<uint64_t, unsigned> write_error_blocks;
  // Blocks whose read responses are lost
  std::set<uint64_t> lost_blocks;
  // Blocks whose next write burst gets no B response. The burst that
  // touches a block takes it out of the set.
  std::set<uint64_t> lost_write_blocks;

 private:
  std::unordered_map<uint64_t, uint8_t> bytes_;
};

// The reference model's view: translation and errors of the testbench,
// architectural bytes of its own
class ModelMemory : public ncv::Memory {
 public:
  ModelMemory(const PageTable &pages, const PhysMemory &phys) : pages_(pages), phys_(phys) {}
  unsigned check(uint64_t vaddr, unsigned bytes, bool store) override;
  uint8_t  read8(uint64_t vaddr) override;
  void     write8(uint64_t vaddr, uint8_t value) override;

  // Byte writes in program order, so the AXI checker can match them
  std::function<void(uint64_t paddr, uint8_t value)> on_write;

  std::unordered_map<uint64_t, uint8_t> bytes;  // physical address to value
  uint64_t                              last_fault_vaddr = 0;

 private:
  const PageTable  &pages_;
  const PhysMemory &phys_;
};

}  // namespace tb

// ============================================================================
// tb_env.cpp
// Memory, MMU and bus models of the top-level testbench
// ============================================================================

#include "tb_env.h"

#include <cstdio>

namespace tb {

void Checker::fail(uint64_t cycle, const std::string &what) {
  failures++;
  if (failures <= 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
  if (failures == 21) std::printf("ERROR further errors not printed\n");
}

// ----------------------------------------------------------------------------
// Page table
// ----------------------------------------------------------------------------

void PageTable::map(uint64_t vaddr, uint64_t paddr, uint64_t bytes, PageSize size, bool read,
                    bool write) {
  uint64_t step = page_bytes(size);
  uint64_t base = vaddr & ~(step - 1);
  uint64_t phys = paddr & ~(step - 1);
  for (uint64_t v = base; v < vaddr + bytes; v += step, phys += step) {
    PageEntry entry;
    entry.ppn   = phys >> 12;
    entry.size  = size;
    entry.read  = read;
    entry.write = write;
    pages_[v]   = entry;
  }
}

const PageEntry *PageTable::lookup(uint64_t vaddr, uint64_t *page_base) const {
  auto it = pages_.upper_bound(vaddr);
  if (it == pages_.begin()) return nullptr;
  --it;
  if (vaddr - it->first >= page_bytes(it->second.size)) return nullptr;
  if (page_base) *page_base = it->first;
  return &it->second;
}

PageEntry *PageTable::lookup_mut(uint64_t vaddr) {
  return const_cast<PageEntry *>(lookup(vaddr));
}

void PageTable::set_fault(uint64_t vaddr, unsigned fault) {
  if (PageEntry *entry = lookup_mut(vaddr)) entry->fault = fault;
}

void PageTable::set_permissions(uint64_t vaddr, bool read, bool write) {
  if (PageEntry *entry = lookup_mut(vaddr)) {
    entry->read  = read;
    entry->write = write;
  }
}

unsigned PageTable::translate(uint64_t vaddr, bool store, uint64_t &paddr) const {
  uint64_t         base  = 0;
  const PageEntry *entry = lookup(vaddr, &base);
  unsigned page_fault    = store ? ncv::CAUSE_STORE_PAGE_FAULT : ncv::CAUSE_LOAD_PAGE_FAULT;
  unsigned access_fault  = store ? ncv::CAUSE_STORE_ACCESS : ncv::CAUSE_LOAD_ACCESS;
  if (!entry || entry->fault == 1) return page_fault;
  if (entry->fault == 2) return access_fault;
  if (store ? !entry->write : !entry->read) return page_fault;
  paddr = (entry->ppn << 12) + (vaddr - base);
  return 0;
}

// ----------------------------------------------------------------------------
// Physical memory
// ----------------------------------------------------------------------------

uint8_t PhysMemory::read8(uint64_t paddr) const {
  auto it = bytes_.find(paddr);
  return it == bytes_.end() ? 0 : it->second;
}

void PhysMemory::write8(uint64_t paddr, uint8_t value) { bytes_[paddr] = value; }

// ----------------------------------------------------------------------------
// Reference model memory
// ----------------------------------------------------------------------------

unsigned ModelMemory::check(uint64_t vaddr, unsigned bytes, bool store) {
  for (uint64_t address = vaddr; address < vaddr + bytes; address++) {
    uint64_t paddr = 0;
    unsigned cause = pages_.translate(address, store, paddr);
    if (!cause && !store) {
      uint64_t block = paddr & ~31ull;
      if (phys_.read_error_blocks.count(block) || phys_.lost_blocks.count(block))
        cause = ncv::CAUSE_LOAD_ACCESS;
    }
    if (cause) {
      last_fault_vaddr = address;
      return cause;
    }
  }
  return 0;
}

uint8_t ModelMemory::read8(uint64_t vaddr) {
  uint64_t paddr = 0;
  pages_.translate(vaddr, false, paddr);
  auto it = bytes.find(paddr);
  return it == bytes.end() ? 0 : it->second;
}

void ModelMemory::write8(uint64_t vaddr, uint8_t value) {
  uint64_t paddr = 0;
  pages_.translate(vaddr, true, paddr);
  bytes[paddr] = value;
  if (on_write) on_write(paddr, value);
}

}  // namespace tb

// ============================================================================
// ncv_memory.h
// Sparse byte memory with fault pages for the model
// ============================================================================

#pragma once

#include <cstdint>
#include <map>
#include <unordered_map>

#include "ncv_model.h"

namespace ncv {

class SparseMemory : public Memory {
 public:
  static constexpr uint64_t kPage = 4096;

  // Faults are set per 4 KiB page, load and store causes separately
  void fault_page(uint64_t vaddr, unsigned load_cause, unsigned store_cause) {
    faults_[vaddr / kPage] = {load_cause, store_cause};
  }
  void clear_faults() { faults_.clear(); }

  unsigned check(uint64_t vaddr, unsigned bytes, bool store) override {
    for (uint64_t page = vaddr / kPage; page <= (vaddr + bytes - 1) / kPage; page++) {
      auto it = faults_.find(page);
      if (it != faults_.end()) {
        unsigned cause = store ? it->second.second : it->second.first;
        if (cause) return cause;
      }
    }
    return 0;
  }

  uint8_t read8(uint64_t vaddr) override {
    auto it = bytes_.find(vaddr);
    return it == bytes_.end() ? 0 : it->second;
  }

  void write8(uint64_t vaddr, uint8_t value) override { bytes_[vaddr] = value; }

  uint64_t read(uint64_t vaddr, unsigned size) {
    uint64_t value = 0;
    for (unsigned k = 0; k < size; k++) value |= uint64_t(read8(vaddr + k)) << (8 * k);
    return value;
  }

  void write(uint64_t vaddr, unsigned size, uint64_t value) {
    for (unsigned k = 0; k < size; k++) write8(vaddr + k, uint8_t(value >> (8 * k)));
  }

  const std::unordered_map<uint64_t, uint8_t> &contents() const { return bytes_; }

 private:
  std::unordered_map<uint64_t, uint8_t>                bytes_;
  std::map<uint64_t, std::pair<unsigned, unsigned>>    faults_;
};

}  // namespace ncv

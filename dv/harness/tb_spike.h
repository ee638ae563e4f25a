// ============================================================================
// tb_spike.h
// Replay of Spike commit logs as a test program
// ============================================================================

#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "ncv_model.h"

namespace tb {

class Harness;

struct Segment {
  uint64_t             vaddr;
  std::vector<uint8_t> bytes;
};

struct VectorWrite {
  unsigned             reg;
  std::vector<uint8_t> bytes;  // 64 bytes, element 0 first
};

// Vector instructions of a kernel with Spike's results
struct SpikeTrace {
  std::vector<Segment>                       segments;
  std::vector<ncv::Request>                  program;
  std::map<size_t, std::vector<VectorWrite>> writes;         // per program index
  std::map<size_t, uint64_t>                 scalars;        // x[rd] or f[rd] written
  std::map<uint64_t, uint8_t>                stores;         // final bytes of every store
  std::map<uint64_t, uint8_t>                scalar_stores;  // bytes written by scalar code
};

// Reads PREFIX.elf and PREFIX.log
bool parse_spike(const std::string &prefix, SpikeTrace &trace, std::string &error);

// Model state after program index prog against Spike's writes
bool compare_with_spike(const SpikeTrace &trace, size_t prog, const ncv::Model &model,
                        const ncv::Completion &completion, std::string &error);

// Runs the kernel on the unit and checks unit, model and Spike
bool run_spike_trace(Harness &h, const std::string &prefix);

}  // namespace tb

// ============================================================================
// spike_model_check.cpp
// Reference model against Spike on the kernels
// ============================================================================

#include <cstdio>
#include <string>

#include "ncv_memory.h"
#include "ncv_model.h"
#include "tb_spike.h"

int main(int argc, char **argv) {
  unsigned failures = 0;
  for (int k = 1; k < argc; k++) {
    tb::SpikeTrace trace;
    std::string    error;
    bool           ok = tb::parse_spike(argv[k], trace, error);

    // The pages of the image, and a faulting page after each of its
    // segments, as the replay maps them. A kernel guards that page with PMP.
    // Spike keeps agnostic elements undisturbed, the model accepts either
    ncv::Model        model;
    ncv::SparseMemory memory;
    model.policy = ncv::AgnosticPolicy::Either;
    for (const tb::Segment &segment : trace.segments) {
      uint64_t after = (segment.vaddr + segment.bytes.size() + 0xfff) & ~0xfffull;
      memory.fault_page(after, ncv::CAUSE_LOAD_ACCESS, ncv::CAUSE_STORE_ACCESS);
    }
    for (const tb::Segment &segment : trace.segments) {
      uint64_t first = segment.vaddr & ~0xfffull;
      uint64_t end   = (segment.vaddr + segment.bytes.size() + 0xfff) & ~0xfffull;
      for (uint64_t page = first; page < end; page += 0x1000) memory.fault_page(page, 0, 0);
    }
    for (const tb::Segment &segment : trace.segments)
      for (size_t b = 0; b < segment.bytes.size(); b++)
        memory.write8(segment.vaddr + b, segment.bytes[b]);
    for (auto &entry : trace.scalar_stores) memory.write8(entry.first, entry.second);
    for (size_t prog = 0; ok && prog < trace.program.size(); prog++) {
      ncv::Completion completion = model.execute(trace.program[prog], memory);
      if (!completion.modeled || completion.exception) {
        error = "program index " + std::to_string(prog) + ": " +
                (completion.modeled ? "unexpected exception" : completion.reason);
        ok    = false;
        break;
      }
      ok = tb::compare_with_spike(trace, prog, model, completion, error);
    }
    for (auto &entry : trace.stores)
      if (ok && memory.read8(entry.first) != entry.second) {
        error = "memory differs from Spike's stores";
        ok    = false;
      }
    std::printf("%s %s: %zu vector instructions%s%s\n", ok ? "PASS" : "FAIL", argv[k],
                trace.program.size(), ok ? "" : ", ", ok ? "" : error.c_str());
    if (!ok) failures++;
  }
  return (failures || argc < 2) ? 1 : 0;
}

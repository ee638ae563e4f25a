// ============================================================================
// tb_fpu_fma.cpp
// Lane FMA sweep against SoftFloat vectors
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_fpu_fma.h"
#include "verilated.h"

namespace {

struct FmaCase {
  std::string file;
  int line = 0;
  bool dual = false;
  int rm = 0;
  int negate_product = 0;
  int negate_addend = 0;
  uint64_t a = 0;
  uint64_t b = 0;
  uint64_t c = 0;
  uint64_t result = 0;
  unsigned flags_low = 0;
  unsigned flags_high = 0;
};

bool load_cases(const std::string& path, std::vector<FmaCase>& cases) {
  std::ifstream in(path);
  if (!in) {
    std::fprintf(stderr, "cannot open %s\n", path.c_str());
    return false;
  }
  std::string text;
  int number = 0;
  while (std::getline(in, text)) {
    number++;
    if (text.empty()) continue;
    std::istringstream fields(text);
    FmaCase entry;
    std::string fmt;
    fields >> fmt >> entry.rm >> entry.negate_product >> entry.negate_addend >> std::hex >>
        entry.a >> entry.b >> entry.c >> entry.result >> entry.flags_low >> entry.flags_high;
    if (fields.fail() || (fmt != "d" && fmt != "s")) {
      std::fprintf(stderr, "%s:%d: cannot parse '%s'\n", path.c_str(), number, text.c_str());
      return false;
    }
    entry.dual = fmt == "s";
    entry.file = path;
    entry.line = number;
    cases.push_back(entry);
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::vector<std::string> files;
  unsigned seed = 1;
  int stall_percent = 20;
  for (int k = 1; k < argc; k++) {
    std::string arg = argv[k];
    if (arg.rfind("+seed=", 0) == 0) {
      seed = std::strtoul(arg.c_str() + 6, nullptr, 0);
    } else if (arg.rfind("+stall=", 0) == 0) {
      stall_percent = std::atoi(arg.c_str() + 7);
    } else if (arg[0] != '+') {
      files.push_back(arg);
    }
  }

  std::vector<FmaCase> cases;
  for (const auto& file : files) {
    if (!load_cases(file, cases)) return 2;
  }
  if (cases.empty()) {
    std::fprintf(stderr, "no vectors given\n");
    return 2;
  }

  auto* context = new VerilatedContext;
  context->commandArgs(argc, argv);
  auto* dut = new Vtb_fpu_fma{context};
  std::mt19937 rng(seed);

  auto tick = [&]() {
    dut->clk_i = 0;
    dut->eval();
    context->timeInc(1);
    dut->clk_i = 1;
    dut->eval();
    context->timeInc(1);
  };

  // Random data on every input while in reset, so nothing relies on it
  dut->rst_ni = 0;
  dut->enable_i = 0;
  dut->valid_i = 0;
  dut->a_i = rng();
  dut->b_i = rng();
  for (int k = 0; k < 3; k++) tick();
  dut->rst_ni = 1;

  std::deque<size_t> expected;
  size_t next = 0;
  size_t checked = 0;
  size_t failed = 0;
  uint64_t cycles = 0;
  const uint64_t cycle_limit = 20 * cases.size() + 1000;

  while (checked < cases.size()) {
    if (++cycles > cycle_limit) {
      std::fprintf(stderr, "watchdog: %zu of %zu results after %llu cycles\n", checked,
                   cases.size(), (unsigned long long)cycles);
      failed++;
      break;
    }

    // Drive inputs ahead of the clock edge
    const bool enable = int(rng() % 100) >= stall_percent;
    const bool send = next < cases.size() && (rng() % 8) != 0;
    dut->enable_i = enable;
    dut->valid_i = send;
    if (send) {
      const FmaCase& entry = cases[next];
      dut->dual_i = entry.dual;
      dut->rm_i = entry.rm;
      dut->negate_product_i = entry.negate_product;
      dut->negate_addend_i = entry.negate_addend;
      dut->a_i = entry.a;
      dut->b_i = entry.b;
      dut->c_i = entry.c;
    } else {
      dut->a_i = (uint64_t(rng()) << 32) | rng();
      dut->b_i = (uint64_t(rng()) << 32) | rng();
    }
    dut->clk_i = 0;
    dut->eval();

    // The output is taken when the pipe advances
    if (dut->valid_o && enable) {
      if (expected.empty()) {
        std::fprintf(stderr, "unexpected result\n");
        failed++;
        break;
      }
      const size_t index = expected.front();
      expected.pop_front();
      const FmaCase& entry = cases[index];
      const unsigned flags = dut->flags_o;
      const unsigned flags_low = flags & 0x1f;
      const unsigned flags_high = (flags >> 5) & 0x1f;
      if (dut->result_o != entry.result || flags_low != entry.flags_low ||
          flags_high != entry.flags_high) {
        if (failed < 20) {
          std::fprintf(stderr,
                       "%s:%d: %s rm %d np %d na %d a %016llx b %016llx c %016llx\n"
                       "  expected %016llx flags %02x %02x, got %016llx flags %02x %02x "
                       "(vector %zu)\n",
                       entry.file.c_str(), entry.line, entry.dual ? "fp32x2" : "fp64", entry.rm,
                       entry.negate_product, entry.negate_addend, (unsigned long long)entry.a,
                       (unsigned long long)entry.b, (unsigned long long)entry.c,
                       (unsigned long long)entry.result, entry.flags_low, entry.flags_high,
                       (unsigned long long)dut->result_o, flags_low, flags_high, index);
        }
        failed++;
      }
      checked++;
    }
    if (send && enable) {
      expected.push_back(next);
      next++;
    }
    tick();
  }

  dut->final();
  std::printf("fpu_fma: %zu vectors, %zu checked, %llu cycles\n", cases.size(), checked,
              (unsigned long long)cycles);
  std::printf("%zu passed, %zu failed\n", checked - (failed > checked ? checked : failed), failed);
  delete dut;
  delete context;
  return failed == 0 ? 0 : 1;
}

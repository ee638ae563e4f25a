// ============================================================================
// tb_main.cpp
// Entry point of the top-level simulation
// ============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tb_harness.h"
#include "tb_spike.h"
#include "tb_tests.h"

namespace {

std::string plusarg(int argc, char **argv, const char *name, const char *fallback) {
  std::string prefix = std::string("+") + name + "=";
  for (int k = 1; k < argc; k++)
    if (std::strncmp(argv[k], prefix.c_str(), prefix.size()) == 0) return argv[k] + prefix.size();
  return fallback;
}

}  // namespace

int main(int argc, char **argv) {
  std::string name = plusarg(argc, argv, "test", "");
  uint64_t    seed = std::strtoull(plusarg(argc, argv, "seed", "1").c_str(), nullptr, 0);
  auto        it   = tb::tests().find(name);
  if (name == "spike") {
    tb::Harness harness(argc, argv, seed);
    bool passed = tb::run_spike_trace(harness, plusarg(argc, argv, "trace", ""));
    std::printf("%s spike seed %llu: %llu cycles, %llu checks, %llu errors\n",
                passed ? "PASS" : "FAIL", (unsigned long long)seed,
                (unsigned long long)harness.cycle(), (unsigned long long)harness.checker.checks,
                (unsigned long long)harness.checker.failures);
    return passed ? 0 : 1;
  }
  if (it == tb::tests().end()) {
    std::printf("unknown test '%s'; tests:", name.c_str());
    for (auto &entry : tb::tests()) std::printf(" %s", entry.first.c_str());
    std::printf("\n");
    return 2;
  }

  tb::Harness harness(argc, argv, seed);
  bool        passed = it->second(harness);
  if (harness.axi.w_hold)
    std::printf("w_hold %u: W held %llu cycles, AW held %llu cycles\n", *harness.axi.w_hold,
                (unsigned long long)harness.w_held_cycles, (unsigned long long)harness.aw_held_cycles);
  if (harness.axi.read_spread)
    std::printf("read_latency %u:%u: %llu reads, %llu to %llu cycles, %u outstanding at most\n",
                harness.axi.read_spread->first, harness.axi.read_spread->second,
                (unsigned long long)harness.ar_count,
                (unsigned long long)(harness.ar_count ? harness.spread_low : 0),
                (unsigned long long)harness.spread_high, harness.reads_peak);
  std::printf("%s %s seed %llu: %llu cycles, %llu checks, %llu errors\n", passed ? "PASS" : "FAIL",
              name.c_str(), (unsigned long long)seed, (unsigned long long)harness.cycle(),
              (unsigned long long)harness.checker.checks, (unsigned long long)harness.checker.failures);
  return passed ? 0 : 1;
}

// ============================================================================
// tb_fpu_divsqrt.cpp
// FP divide and square-root lane against SoftFloat and the model
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_fpu_divsqrt.h"
#include "ncv_fp.h"
#include "verilated.h"

namespace {

// Codes of tb_fpu_divsqrt.sv, in order
const std::vector<std::string> kOps = {"Div", "Rdiv", "Sqrt"};
constexpr unsigned kDiv = 0;
constexpr unsigned kRdiv = 1;
constexpr unsigned kSqrt = 2;

// Radix-4 digits per element and cycles around them
constexpr unsigned kDoubleDigits = 28;
constexpr unsigned kSingleDigits = 14;
constexpr int kMaxReports = 20;

struct Case {
  std::string where;
  unsigned code = 0;
  unsigned dual = 0;
  unsigned rm = 0;
  uint64_t a = 0;
  uint64_t b = 0;
  uint64_t result = 0;
  unsigned flags = 0;
};

int find_code(const std::string& name) {
  for (size_t index = 0; index < kOps.size(); index++) {
    if (kOps[index] == name) return static_cast<int>(index);
  }
  return -1;
}

bool parse_line(const std::string& text, Case& entry) {
  std::istringstream fields(text);
  std::string op;
  std::string fmt;
  unsigned flags_low = 0;
  unsigned flags_high = 0;
  fields >> op >> fmt >> entry.rm >> std::hex >> entry.a >> entry.b >> entry.result >> flags_low >>
      flags_high;
  const int code = find_code(op);
  if (fields.fail() || code < 0 || (fmt != "s" && fmt != "d") || entry.rm > 4) return false;
  entry.code = static_cast<unsigned>(code);
  entry.dual = fmt == "s";
  entry.flags = (flags_high << 5) | flags_low;
  return true;
}

bool load_cases(const std::string& path, std::vector<Case>& cases) {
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
    Case entry;
    if (!parse_line(text, entry)) {
      std::fprintf(stderr, "%s:%d: cannot parse '%s'\n", path.c_str(), number, text.c_str());
      return false;
    }
    entry.where = path + ":" + std::to_string(number);
    cases.push_back(entry);
  }
  return true;
}

// ----------------------------------------------------------------------------
// Elements and latency
// ----------------------------------------------------------------------------

struct FloatShape {
  unsigned exp_bits;
  unsigned man_bits;
  uint64_t bias() const { return (1ull << (exp_bits - 1)) - 1; }
  uint64_t exp_max() const { return (1ull << exp_bits) - 1; }
  uint64_t exp_of(uint64_t bits) const { return (bits >> man_bits) & exp_max(); }
  uint64_t man_of(uint64_t bits) const { return bits & ((1ull << man_bits) - 1); }
  bool sign_of(uint64_t bits) const { return (bits >> (exp_bits + man_bits)) & 1; }
  uint64_t pack(uint64_t sign, uint64_t exp, uint64_t man) const {
    return (sign << (exp_bits + man_bits)) | (exp << man_bits) | (man & ((1ull << man_bits) - 1));
  }
};

const FloatShape kSingle = {8, 23};
const FloatShape kDouble = {11, 52};

unsigned element_count(const Case& entry) { return entry.dual ? 2 : 1; }

uint64_t element_of(uint64_t word, const Case& entry, unsigned index) {
  return entry.dual ? (word >> (32 * index)) & 0xffffffffull : word;
}

// Zero, infinity and NaN operands, and negative radicands, skip the recurrence
bool is_special(const Case& entry, unsigned index) {
  const FloatShape& shape = entry.dual ? kSingle : kDouble;
  uint64_t a = element_of(entry.a, entry, index);
  uint64_t b = element_of(entry.b, entry, index);
  if (entry.code == kRdiv) std::swap(a, b);
  auto odd = [&shape](uint64_t bits) {
    const uint64_t exp = shape.exp_of(bits);
    return exp == shape.exp_max() || (exp == 0 && shape.man_of(bits) == 0);
  };
  if (entry.code == kSqrt) return odd(a) || shape.sign_of(a);
  return odd(a) || odd(b);
}

// Cycles from the accepting edge to the first cycle with valid_o
unsigned expected_latency(const Case& entry, unsigned steps_per_cycle) {
  const unsigned iterate = (entry.dual ? kSingleDigits : kDoubleDigits) / steps_per_cycle;
  unsigned cycles = 1;
  for (unsigned index = 0; index < element_count(entry); index++) {
    cycles += is_special(entry, index) ? 2 : 2 + iterate;
  }
  return cycles;
}

// ----------------------------------------------------------------------------
// Random sweep against the reference model
// ----------------------------------------------------------------------------

uint64_t random_float(std::mt19937_64& rng, const FloatShape& shape) {
  const uint64_t sign = rng() & 1;
  uint64_t man = rng() >> (rng() % 64);
  if (rng() % 4 == 0) man = ~(rng() >> (rng() % 64));
  switch (rng() % 10) {
    case 0: {
      const uint64_t quiet = 1ull << (shape.man_bits - 1);
      const uint64_t picks[] = {0, 1, quiet, quiet | 1};
      const uint64_t exps[] = {0, shape.exp_max(), shape.exp_max(), shape.exp_max()};
      const unsigned pick = rng() % 4;
      return shape.pack(sign, exps[pick], pick == 0 ? 0 : picks[pick]);
    }
    case 1:
    case 2: return shape.pack(sign, 0, man);
    case 3: return shape.pack(sign, shape.exp_max() - 1 - rng() % 4, man);
    case 4: return shape.pack(sign, 1 + rng() % 4, man);
    case 5:
    case 6: return shape.pack(sign, shape.bias() - 8 + rng() % 17, man);
    default: return shape.pack(sign, 1 + rng() % (shape.exp_max() - 1), man);
  }
}

uint64_t model_element(const Case& entry, uint64_t a, uint64_t b, unsigned& flags) {
  const ncv::FpFormat fmt = entry.dual ? ncv::FpFormat::F32 : ncv::FpFormat::F64;
  if (entry.code == kSqrt) return ncv::fp_sqrt(fmt, a, entry.rm, flags);
  if (entry.code == kRdiv) return ncv::fp_div(fmt, b, a, entry.rm, flags);
  return ncv::fp_div(fmt, a, b, entry.rm, flags);
}

Case random_case(std::mt19937_64& rng, long index) {
  Case entry;
  entry.code = rng() % 4 == 0 ? kSqrt : (rng() % 4 == 0 ? kRdiv : kDiv);
  entry.dual = rng() & 1;
  entry.rm = rng() % 5;
  entry.where = "random " + std::to_string(index);
  const FloatShape& shape = entry.dual ? kSingle : kDouble;
  for (unsigned element = 0; element < element_count(entry); element++) {
    uint64_t a = random_float(rng, shape);
    uint64_t b = random_float(rng, shape);
    if (entry.code == kSqrt && rng() % 4 != 0) a &= ~(1ull << (shape.exp_bits + shape.man_bits));
    // Short dividends over powers of two give exact subnormal ties
    if (entry.code != kSqrt && rng() % 8 == 0) {
      const uint64_t exp = rng() % (shape.man_bits + 2);
      a = shape.pack(rng() & 1, exp, (rng() % 64) << (shape.man_bits - 6 - rng() % 8));
      b = shape.pack(rng() & 1, shape.bias() + 1 + rng() % 24, 0);
      if (entry.code == kRdiv) std::swap(a, b);
    }
    unsigned flags = 0;
    const uint64_t result = model_element(entry, a, b, flags);
    const unsigned shift = 32 * element;
    entry.a |= a << shift;
    entry.b |= b << shift;
    entry.result |= result << shift;
    entry.flags |= flags << (5 * element);
  }
  return entry;
}

// ----------------------------------------------------------------------------
// Scoring
// ----------------------------------------------------------------------------

struct Score {
  long passed = 0;
  long failed = 0;
  int reports = 0;
  // Elements seen with each flag, and subnormal results
  long flag_hits[5] = {0, 0, 0, 0, 0};
  long subnormal_hits = 0;

  void fail(const std::string& where, const std::string& what) {
    failed++;
    if (reports++ < kMaxReports) std::fprintf(stderr, "%s: %s\n", where.c_str(), what.c_str());
  }

  void count(const Case& entry) {
    const FloatShape& shape = entry.dual ? kSingle : kDouble;
    for (unsigned index = 0; index < element_count(entry); index++) {
      const unsigned flags = (entry.flags >> (5 * index)) & 0x1f;
      for (unsigned bit = 0; bit < 5; bit++) flag_hits[bit] += (flags >> bit) & 1;
      const uint64_t value = element_of(entry.result, entry, index);
      if (shape.exp_of(value) == 0 && shape.man_of(value) != 0) subnormal_hits++;
    }
  }
};

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "%016llx", static_cast<unsigned long long>(value));
  return text;
}

unsigned plusarg(const VerilatedContext& context, const char* name, unsigned fallback) {
  const char* match = const_cast<VerilatedContext&>(context).commandArgsPlusMatch(name);
  std::string text(match);
  std::string prefix = std::string("+") + name + "=";
  if (text.rfind(prefix, 0) != 0) return fallback;
  return static_cast<unsigned>(std::strtoul(text.c_str() + prefix.size(), nullptr, 0));
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const unsigned seed = plusarg(*context, "seed", 1);
  const unsigned steps_per_cycle = plusarg(*context, "steps", 2);
  const unsigned valid_percent = plusarg(*context, "valid", 80);
  const unsigned ready_percent = plusarg(*context, "ready", 80);
  // Chance of an abort in a cycle, in tenths of a percent
  const unsigned abort_permille = plusarg(*context, "abort", 0);
  const unsigned reset_at = plusarg(*context, "reset_at", 0);
  const unsigned random_count = plusarg(*context, "random", 0);

  std::vector<Case> cases;
  for (int arg = 1; arg < argc; arg++) {
    if (argv[arg][0] == '+') continue;
    if (!load_cases(argv[arg], cases)) return 1;
  }
  std::mt19937_64 sweep(seed);
  for (long index = 0; index < static_cast<long>(random_count); index++) {
    cases.push_back(random_case(sweep, index));
  }
  if (cases.empty()) {
    std::fprintf(stderr, "no test vectors given\n");
    return 1;
  }

  std::deque<const Case*> pending;
  for (const Case& entry : cases) pending.push_back(&entry);

  std::mt19937 rng(seed);
  auto chance = [&rng](unsigned percent) { return (rng() % 100) < percent; };

  auto top = std::make_unique<Vtb_fpu_divsqrt>(context.get());
  Score score;
  long aborted = 0;

  top->clk_i = 0;
  top->rst_ni = 0;
  top->eval();
  top->clk_i = 1;
  top->eval();
  top->clk_i = 0;
  top->rst_ni = 1;
  top->eval();

  // The unit holds one operation. inflight is it, from the accepting edge
  // until its result is taken or dropped.
  const Case* inflight = nullptr;
  long accepted_at = 0;
  bool seen_valid = false;

  const long watchdog = 80L * static_cast<long>(cases.size()) + 1000;
  long cycle = 0;
  for (; cycle < watchdog && !(pending.empty() && inflight == nullptr); cycle++) {
    const bool in_reset = reset_at != 0 && (cycle == reset_at || cycle == reset_at + 1);
    const bool abort = !in_reset && (rng() % 1000) < abort_permille;
    const bool ready = chance(ready_percent);
    const Case* offer = (!pending.empty() && chance(valid_percent)) ? pending.front() : nullptr;

    // Idle inputs carry random values, which the unit must ignore
    const Case* drive = offer ? offer : &cases[rng() % cases.size()];
    top->abort_i = abort;
    top->valid_i = offer != nullptr;
    top->op_code_i = drive->code;
    top->dual_i = drive->dual;
    top->rm_i = drive->rm;
    top->a_i = drive->a;
    top->b_i = drive->b;
    top->ready_i = ready;
    if (in_reset) top->rst_ni = 0;
    top->eval();

    if (in_reset) {
      if (inflight) pending.push_front(inflight);
      inflight = nullptr;
    } else {
      // Output side
      if (top->valid_o && !inflight) {
        score.fail("cycle " + std::to_string(cycle), "valid_o with nothing in flight");
      }
      if (inflight && top->valid_o && !seen_valid) {
        seen_valid = true;
        const long latency = cycle - accepted_at;
        const long expected = expected_latency(*inflight, steps_per_cycle);
        if (latency != expected) {
          score.fail(inflight->where, "latency " + std::to_string(latency) + ", expected " +
                                          std::to_string(expected));
        }
      }
      if (inflight && !seen_valid && cycle - accepted_at > 64) {
        score.fail(inflight->where, "no result after 64 cycles");
        inflight = nullptr;
      }
      const Case* taken = nullptr;
      if (inflight && top->valid_o && ready && !abort) {
        taken = inflight;
        const long before = score.failed;
        if (top->result_o != taken->result) {
          score.fail(taken->where, kOps[taken->code] + " result " + hex(top->result_o) +
                                       " expected " + hex(taken->result));
        } else if (top->flags_o != taken->flags) {
          score.fail(taken->where, kOps[taken->code] + " flags " + hex(top->flags_o) +
                                       " expected " + hex(taken->flags));
        }
        if (score.failed == before) score.passed++;
        score.count(*taken);
        inflight = nullptr;
      }

      // An aborted operation goes back to the queue to be run again
      if (abort && inflight) {
        pending.push_front(inflight);
        inflight = nullptr;
        aborted++;
      }

      // Input side
      const bool expect_ready = !abort && (inflight == nullptr || (taken != nullptr));
      if (top->ready_o != expect_ready) {
        score.fail("cycle " + std::to_string(cycle),
                   "ready_o is " + std::to_string(top->ready_o) + ", expected " +
                       std::to_string(expect_ready));
      }
      if (offer && top->ready_o) {
        pending.pop_front();
        inflight = offer;
        accepted_at = cycle;
        seen_valid = false;
      }
    }

    top->clk_i = 1;
    top->eval();
    top->clk_i = 0;
    top->rst_ni = 1;
    top->eval();
  }

  if (!(pending.empty() && inflight == nullptr)) {
    std::fprintf(stderr, "watchdog: %ld cycles with work outstanding\n", cycle);
    score.failed++;
  }

  // A long run that never raised a flag or made a subnormal did not test it
  if (score.passed >= 1000) {
    const char* names[5] = {"NX", "UF", "OF", "DZ", "NV"};
    for (unsigned bit = 0; bit < 5; bit++) {
      if (score.flag_hits[bit] == 0) score.fail("coverage", std::string("no ") + names[bit]);
    }
    if (score.subnormal_hits == 0) score.fail("coverage", "no subnormal result");
  }
  top->final();

  std::printf("fpu_divsqrt steps %u seed %u valid %u%% ready %u%% abort %u/1000%s: %zu vectors, "
              "%ld aborted, %ld cycles\n",
              steps_per_cycle, seed, valid_percent, ready_percent, abort_permille,
              reset_at ? " with reset" : "", cases.size(), aborted, cycle);
  std::printf("elements with NV %ld DZ %ld OF %ld UF %ld NX %ld, subnormal results %ld\n",
              score.flag_hits[4], score.flag_hits[3], score.flag_hits[2], score.flag_hits[1],
              score.flag_hits[0], score.subnormal_hits);
  std::printf("%ld passed, %ld failed\n", score.passed, score.failed);
  return score.failed == 0 ? 0 : 1;
}

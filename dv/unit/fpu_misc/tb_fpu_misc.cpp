// ============================================================================
// tb_fpu_misc.cpp
// FP misc and conversion pipes against SoftFloat and the model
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

#include "Vtb_fpu_misc.h"
#include "ncv_fp.h"
#include "verilated.h"

namespace {

// Codes of tb_fpu_misc.sv, in order
const std::vector<std::string> kMiscOps = {
    "Min",  "Max",  "Sgnj",  "Sgnjn", "Sgnjx", "Mfeq", "Mfne", "Mflt",
    "Mfle", "Mfgt", "Mfge",  "Class", "Merge", "Mv",   "Rec7", "Rsqrt7",
};

const std::vector<std::string> kCvtOps = {
    "CvtXuF",     "CvtXF",     "CvtRtzXuF", "CvtRtzXF",   "CvtFXu",    "CvtFX",
    "WcvtXuF",    "WcvtXF",    "WcvtRtzXuF", "WcvtRtzXF", "WcvtFXu",   "WcvtFX",
    "WcvtFF",     "NcvtXuF",   "NcvtXF",    "NcvtRtzXuF", "NcvtRtzXF", "NcvtFXu",
    "NcvtFX",     "NcvtFF",    "NcvtRodFF",
};

constexpr int kMiscDepth = 1;
constexpr int kCvtDepth = 2;
constexpr int kMaxReports = 20;

enum class Unit { Misc, Cvt };

struct Case {
  std::string where;
  std::string op_name;
  Unit unit = Unit::Misc;
  unsigned code = 0;
  unsigned dual = 0;
  unsigned sew = 0;
  unsigned rm = 0;
  uint64_t a = 0;
  uint64_t b = 0;
  unsigned select = 0;
  uint64_t result = 0;
  unsigned mask = 0;
  unsigned flags = 0;
};

int find_code(const std::vector<std::string>& names, const std::string& name) {
  for (size_t index = 0; index < names.size(); index++) {
    if (names[index] == name) return static_cast<int>(index);
  }
  return -1;
}

bool parse_line(const std::string& text, Case& entry) {
  std::istringstream fields(text);
  std::string unit;
  fields >> unit >> entry.op_name;
  unsigned flags_low = 0;
  unsigned flags_high = 0;
  int code = -1;
  if (unit == "misc") {
    std::string fmt;
    fields >> fmt >> entry.rm >> std::hex >> entry.a >> entry.b >> entry.select >> entry.result >>
        entry.mask >> flags_low >> flags_high;
    entry.unit = Unit::Misc;
    entry.dual = fmt == "s";
    code = find_code(kMiscOps, entry.op_name);
    if (fmt != "s" && fmt != "d") return false;
  } else if (unit == "cvt") {
    fields >> entry.sew >> entry.rm >> std::hex >> entry.a >> entry.result >> flags_low >>
        flags_high;
    entry.unit = Unit::Cvt;
    code = find_code(kCvtOps, entry.op_name);
    if (entry.sew != 16 && entry.sew != 32 && entry.sew != 64) return false;
  } else {
    return false;
  }
  if (fields.fail() || code < 0) return false;
  entry.code = static_cast<unsigned>(code);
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

unsigned sew_code(unsigned sew) { return sew == 16 ? 1 : (sew == 32 ? 2 : 3); }

// Reference pipe of one unit: a slot per register stage, advanced on enable
struct Pipe {
  std::deque<const Case*> pending;
  std::vector<const Case*> stages;
  int depth = 0;
  bool enable = false;
  const Case* issue = nullptr;

  explicit Pipe(int stage_count) : stages(stage_count, nullptr), depth(stage_count) {}

  const Case* head() const { return stages[depth - 1]; }

  void advance() {
    for (int stage = depth - 1; stage > 0; stage--) stages[stage] = stages[stage - 1];
    stages[0] = issue;
  }

  // Work in flight goes back to the queue, oldest first
  void reset() {
    for (int stage = 0; stage < depth; stage++) {
      if (stages[stage]) pending.push_front(stages[stage]);
      stages[stage] = nullptr;
    }
  }

  bool idle() const {
    if (!pending.empty()) return false;
    for (const Case* stage : stages) {
      if (stage) return false;
    }
    return true;
  }
};

struct Score {
  long passed = 0;
  long failed = 0;
  int reports = 0;

  void fail(const Case& entry, const char* what, uint64_t got, uint64_t expected) {
    failed++;
    if (reports++ < kMaxReports) {
      std::fprintf(stderr, "%s: %s %s: got %016llx expected %016llx\n", entry.where.c_str(),
                   entry.op_name.c_str(), what, static_cast<unsigned long long>(got),
                   static_cast<unsigned long long>(expected));
    }
  }
};

// ----------------------------------------------------------------------------
// Random sweep against the reference model
// ----------------------------------------------------------------------------

struct FloatShape {
  unsigned exp_bits;
  unsigned man_bits;
  uint64_t bias() const { return (1ull << (exp_bits - 1)) - 1; }
  uint64_t exp_max() const { return (1ull << exp_bits) - 1; }
  uint64_t pack(uint64_t sign, uint64_t exp, uint64_t man) const {
    return (sign << (exp_bits + man_bits)) | (exp << man_bits) | (man & ((1ull << man_bits) - 1));
  }
};

const FloatShape kSingle = {8, 23};
const FloatShape kDouble = {11, 52};

// Specials, subnormals, the integer range, the range edges and raw bits.
// centre and spread pick the binades of the integer-range style.
uint64_t random_float(std::mt19937_64& rng, const FloatShape& shape, uint64_t centre,
                      unsigned spread) {
  const uint64_t sign = rng() & 1;
  const uint64_t man = rng() >> (rng() % 64);
  switch (rng() % 8) {
    case 0: {
      const uint64_t quiet = 1ull << (shape.man_bits - 1);
      const uint64_t picks[] = {0, 1, quiet, quiet | 1};
      const uint64_t exps[] = {0, shape.exp_max(), shape.exp_max(), shape.exp_max()};
      const unsigned pick = rng() % 4;
      return shape.pack(sign, exps[pick], pick == 0 ? (rng() % 2) : picks[pick]);
    }
    case 1: return shape.pack(sign, 0, man);
    case 2:
    case 3: return shape.pack(sign, centre - spread + rng() % (2 * spread + 1), man);
    case 4: return shape.pack(sign, shape.exp_max() - 1 - rng() % 3, man);
    case 5: return shape.pack(sign, 1 + rng() % 3, man);
    default: return rng() & ((2ull << (shape.exp_bits + shape.man_bits)) - 1);
  }
}

uint64_t random_int(std::mt19937_64& rng, unsigned bits) {
  const uint64_t mask = bits >= 64 ? ~0ull : (1ull << bits) - 1;
  uint64_t value = rng() >> (rng() % 64);
  if (rng() & 1) value = ~value + 1;
  return value & mask;
}

ncv::FpFormat format_of(unsigned bits) {
  return bits == 64 ? ncv::FpFormat::F64 : ncv::FpFormat::F32;
}

struct MiscElement {
  uint64_t result = 0;
  unsigned mask = 0;
  unsigned flags = 0;
};

MiscElement model_misc(const std::string& op, unsigned bits, unsigned rm, uint64_t a, uint64_t b,
                       unsigned select) {
  const ncv::FpFormat fmt = format_of(bits);
  const uint64_t sign = 1ull << (bits - 1);
  MiscElement out;
  if (op == "Min") out.result = ncv::fp_min(fmt, a, b, out.flags);
  if (op == "Max") out.result = ncv::fp_max(fmt, a, b, out.flags);
  if (op == "Sgnj") out.result = (a & ~sign) | (b & sign);
  if (op == "Sgnjn") out.result = (a & ~sign) | (~b & sign);
  if (op == "Sgnjx") out.result = a ^ (b & sign);
  if (op == "Mfeq") out.mask = ncv::fp_eq(fmt, a, b, out.flags);
  if (op == "Mfne") out.mask = !ncv::fp_eq(fmt, a, b, out.flags);
  if (op == "Mflt") out.mask = ncv::fp_lt(fmt, a, b, out.flags);
  if (op == "Mfle") out.mask = ncv::fp_le(fmt, a, b, out.flags);
  if (op == "Mfgt") out.mask = ncv::fp_lt(fmt, b, a, out.flags);
  if (op == "Mfge") out.mask = ncv::fp_le(fmt, b, a, out.flags);
  if (op == "Class") out.result = ncv::fp_class(fmt, a);
  if (op == "Merge") out.result = select ? b : a;
  if (op == "Mv") out.result = b;
  if (op == "Rec7") out.result = ncv::fp_rec7(fmt, a, rm, out.flags);
  if (op == "Rsqrt7") out.result = ncv::fp_rsqrt7(fmt, a, out.flags);
  return out;
}

Case random_misc(std::mt19937_64& rng, long index) {
  Case entry;
  entry.unit = Unit::Misc;
  entry.code = rng() % kMiscOps.size();
  entry.op_name = kMiscOps[entry.code];
  entry.dual = rng() & 1;
  entry.rm = rng() % 5;
  entry.where = "random misc " + std::to_string(index);
  const unsigned bits = entry.dual ? 32 : 64;
  const FloatShape& shape = entry.dual ? kSingle : kDouble;
  for (unsigned element = 0; element < (entry.dual ? 2u : 1u); element++) {
    const uint64_t a = random_float(rng, shape, shape.bias(), 4);
    // Close pairs reach the low magnitude bits of the compare
    uint64_t b = random_float(rng, shape, shape.bias(), 4);
    if (rng() % 4 == 0) b = a ^ (rng() % 4 == 0 ? (1ull << (bits - 1)) : (rng() & 0xff));
    const unsigned select = rng() & 1;
    const MiscElement out = model_misc(entry.op_name, bits, entry.rm, a, b, select);
    const unsigned shift = 32 * element;
    entry.a |= a << shift;
    entry.b |= b << shift;
    entry.select |= select << element;
    entry.result |= out.result << shift;
    entry.mask |= out.mask << element;
    entry.flags |= out.flags << (5 * element);
  }
  return entry;
}

struct CvtForm {
  const char* op;
  unsigned sew;
  unsigned src_bits;
  unsigned dst_bits;
  char kind;  // f: float to int, i: int to float, w: FP32 to FP64, n: FP64 to FP32
  bool is_signed;
  bool rtz;
};

// Every built operation and SEW
const CvtForm kCvtForms[] = {
    {"CvtXuF", 32, 32, 32, 'f', false, false},   {"CvtXuF", 64, 64, 64, 'f', false, false},
    {"CvtXF", 32, 32, 32, 'f', true, false},     {"CvtXF", 64, 64, 64, 'f', true, false},
    {"CvtRtzXuF", 32, 32, 32, 'f', false, true}, {"CvtRtzXuF", 64, 64, 64, 'f', false, true},
    {"CvtRtzXF", 32, 32, 32, 'f', true, true},   {"CvtRtzXF", 64, 64, 64, 'f', true, true},
    {"CvtFXu", 32, 32, 32, 'i', false, false},   {"CvtFXu", 64, 64, 64, 'i', false, false},
    {"CvtFX", 32, 32, 32, 'i', true, false},     {"CvtFX", 64, 64, 64, 'i', true, false},
    {"WcvtXuF", 32, 32, 64, 'f', false, false},  {"WcvtXF", 32, 32, 64, 'f', true, false},
    {"WcvtRtzXuF", 32, 32, 64, 'f', false, true}, {"WcvtRtzXF", 32, 32, 64, 'f', true, true},
    {"WcvtFXu", 16, 16, 32, 'i', false, false},  {"WcvtFXu", 32, 32, 64, 'i', false, false},
    {"WcvtFX", 16, 16, 32, 'i', true, false},    {"WcvtFX", 32, 32, 64, 'i', true, false},
    {"WcvtFF", 32, 32, 64, 'w', false, false},   {"NcvtXuF", 16, 32, 16, 'f', false, false},
    {"NcvtXuF", 32, 64, 32, 'f', false, false},  {"NcvtXF", 16, 32, 16, 'f', true, false},
    {"NcvtXF", 32, 64, 32, 'f', true, false},    {"NcvtRtzXuF", 16, 32, 16, 'f', false, true},
    {"NcvtRtzXuF", 32, 64, 32, 'f', false, true}, {"NcvtRtzXF", 16, 32, 16, 'f', true, true},
    {"NcvtRtzXF", 32, 64, 32, 'f', true, true},  {"NcvtFXu", 32, 64, 32, 'i', false, false},
    {"NcvtFX", 32, 64, 32, 'i', true, false},    {"NcvtFF", 32, 64, 32, 'n', false, false},
    {"NcvtRodFF", 32, 64, 32, 'n', false, false},
};

Case random_cvt(std::mt19937_64& rng, long index) {
  const CvtForm& form = kCvtForms[rng() % (sizeof(kCvtForms) / sizeof(kCvtForms[0]))];
  Case entry;
  entry.unit = Unit::Cvt;
  entry.op_name = form.op;
  entry.code = find_code(kCvtOps, form.op);
  entry.sew = form.sew;
  entry.rm = rng() % 5;
  entry.where = "random cvt " + std::to_string(index);
  const unsigned wider = form.src_bits > form.dst_bits ? form.src_bits : form.dst_bits;
  const unsigned elements = wider == 64 ? 1 : 2;
  const unsigned rm = form.rtz ? ncv::RM_RTZ : entry.rm;
  for (unsigned element = 0; element < elements; element++) {
    uint64_t a = 0;
    uint64_t result = 0;
    unsigned flags = 0;
    const FloatShape& src_shape = form.src_bits == 64 ? kDouble : kSingle;
    switch (form.kind) {
      case 'f':
        a = random_float(rng, src_shape, src_shape.bias() + form.dst_bits / 2,
                         form.dst_bits / 2 + 4);
        result = ncv::fp_to_int(format_of(form.src_bits), a, form.dst_bits, form.is_signed, rm,
                                flags);
        break;
      case 'i':
        a = random_int(rng, form.src_bits);
        result = ncv::fp_from_int(format_of(form.dst_bits), a, form.src_bits, form.is_signed, rm,
                                  flags);
        break;
      case 'w':
        a = random_float(rng, kSingle, kSingle.bias(), 130);
        result = ncv::fp_widen(a, flags);
        break;
      default:
        a = random_float(rng, kDouble, kDouble.bias() - 10, 150);
        result = ncv::fp_narrow(a, entry.op_name == "NcvtRodFF" ? ncv::RM_ODD : rm, flags);
        break;
    }
    const uint64_t dst_mask = form.dst_bits == 64 ? ~0ull : (1ull << form.dst_bits) - 1;
    entry.a |= a << (element * form.src_bits);
    entry.result |= (result & dst_mask) << (element * form.dst_bits);
    entry.flags |= flags << (5 * element);
  }
  return entry;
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
  const unsigned enable_percent = plusarg(*context, "enable", 85);
  const unsigned valid_percent = plusarg(*context, "valid", 80);
  const unsigned reset_at = plusarg(*context, "reset_at", 0);
  const unsigned random_count = plusarg(*context, "random", 0);

  std::vector<Case> cases;
  for (int arg = 1; arg < argc; arg++) {
    if (argv[arg][0] == '+') continue;
    if (!load_cases(argv[arg], cases)) return 1;
  }
  std::mt19937_64 sweep(seed);
  for (long index = 0; index < static_cast<long>(random_count); index++) {
    cases.push_back(random_misc(sweep, index));
    cases.push_back(random_cvt(sweep, index));
  }
  if (cases.empty()) {
    std::fprintf(stderr, "no test vectors given\n");
    return 1;
  }

  Pipe misc(kMiscDepth);
  Pipe cvt(kCvtDepth);
  for (const Case& entry : cases) (entry.unit == Unit::Misc ? misc : cvt).pending.push_back(&entry);

  std::mt19937 rng(seed);
  auto chance = [&rng](unsigned percent) { return (rng() % 100) < percent; };

  auto top = std::make_unique<Vtb_fpu_misc>(context.get());
  Score score;

  top->clk_i = 0;
  top->rst_ni = 0;
  top->eval();
  top->clk_i = 1;
  top->eval();
  top->clk_i = 0;
  top->rst_ni = 1;
  top->eval();

  const long watchdog = 40L * static_cast<long>(cases.size()) + 1000;
  long cycle = 0;
  for (; cycle < watchdog && !(misc.idle() && cvt.idle()); cycle++) {
    const bool in_reset = reset_at != 0 && (cycle == reset_at || cycle == reset_at + 1);

    // Drive
    misc.enable = chance(enable_percent);
    cvt.enable = chance(enable_percent);
    misc.issue = (!in_reset && !misc.pending.empty() && chance(valid_percent))
                     ? misc.pending.front() : nullptr;
    cvt.issue = (!in_reset && !cvt.pending.empty() && chance(valid_percent))
                    ? cvt.pending.front() : nullptr;
    if (misc.issue && misc.enable) misc.pending.pop_front();
    if (cvt.issue && cvt.enable) cvt.pending.pop_front();

    // Idle inputs carry random values, which the pipes must ignore
    const Case* misc_in = misc.issue ? misc.issue : &cases[rng() % cases.size()];
    const Case* cvt_in = cvt.issue ? cvt.issue : &cases[rng() % cases.size()];
    top->misc_enable_i = misc.enable;
    top->misc_valid_i = misc.issue != nullptr;
    top->misc_code_i = misc_in->unit == Unit::Misc ? misc_in->code : 0;
    top->misc_dual_i = misc_in->dual;
    top->misc_rm_i = misc_in->rm;
    top->misc_a_i = misc_in->a;
    top->misc_b_i = misc_in->b;
    top->misc_select_i = misc_in->select;
    top->cvt_enable_i = cvt.enable;
    top->cvt_valid_i = cvt.issue != nullptr;
    top->cvt_code_i = cvt_in->unit == Unit::Cvt ? cvt_in->code : 0;
    top->cvt_sew_i = sew_code(cvt_in->unit == Unit::Cvt ? cvt_in->sew : 64);
    top->cvt_rm_i = cvt_in->rm;
    top->cvt_a_i = cvt_in->a;
    if (!top->misc_valid_i) top->misc_code_i = rng() % kMiscOps.size();
    if (in_reset) top->rst_ni = 0;
    top->eval();

    if (in_reset) {
      misc.reset();
      cvt.reset();
    } else {
      // Check the output stage, once per case as it leaves
      const Case* misc_head = misc.head();
      if (top->misc_valid_o != (misc_head != nullptr)) {
        std::fprintf(stderr, "cycle %ld: misc valid_o is %d, expected %d\n", cycle,
                     top->misc_valid_o, misc_head != nullptr);
        score.failed++;
      } else if (misc_head && misc.enable) {
        const long before = score.failed;
        if (top->misc_result_o != misc_head->result) {
          score.fail(*misc_head, "result", top->misc_result_o, misc_head->result);
        } else if (top->misc_mask_o != misc_head->mask) {
          score.fail(*misc_head, "mask", top->misc_mask_o, misc_head->mask);
        } else if (top->misc_flags_o != misc_head->flags) {
          score.fail(*misc_head, "flags", top->misc_flags_o, misc_head->flags);
        }
        if (score.failed == before) score.passed++;
      }

      const Case* cvt_head = cvt.head();
      if (top->cvt_valid_o != (cvt_head != nullptr)) {
        std::fprintf(stderr, "cycle %ld: cvt valid_o is %d, expected %d\n", cycle,
                     top->cvt_valid_o, cvt_head != nullptr);
        score.failed++;
      } else if (cvt_head && cvt.enable) {
        const long before = score.failed;
        if (top->cvt_result_o != cvt_head->result) {
          score.fail(*cvt_head, "result", top->cvt_result_o, cvt_head->result);
        } else if (top->cvt_flags_o != cvt_head->flags) {
          score.fail(*cvt_head, "flags", top->cvt_flags_o, cvt_head->flags);
        }
        if (score.failed == before) score.passed++;
      }
    }

    top->clk_i = 1;
    top->eval();
    top->clk_i = 0;
    top->rst_ni = 1;
    top->eval();
    if (!in_reset) {
      if (misc.enable) misc.advance();
      if (cvt.enable) cvt.advance();
    }
  }

  if (!(misc.idle() && cvt.idle())) {
    std::fprintf(stderr, "watchdog: %ld cycles with work outstanding\n", cycle);
    score.failed++;
  }
  top->final();

  std::printf("fpu_misc seed %u enable %u%% valid %u%%%s: %zu vectors in %ld cycles\n", seed,
              enable_percent, valid_percent, reset_at ? " with reset" : "", cases.size(), cycle);
  std::printf("%ld passed, %ld failed\n", score.passed, score.failed);
  return score.failed == 0 ? 0 : 1;
}

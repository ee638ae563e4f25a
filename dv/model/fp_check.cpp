// ============================================================================
// fp_check.cpp
// Compares the model FP routines with a SoftFloat sweep
// ============================================================================

#include <cstdio>
#include <cstring>
#include <iostream>
#include <sstream>
#include <string>

#include "ncv_fp.h"

using namespace ncv;

int main() {
  std::string line;
  unsigned long cases    = 0;
  unsigned long failures = 0;
  while (std::getline(std::cin, line)) {
    std::istringstream in(line);
    std::string        op, fmt_name;
    unsigned           rm;
    uint64_t           a, b, c, expected;
    unsigned           expected_flags;
    in >> op >> fmt_name >> rm >> std::hex >> a >> b >> c >> expected >> expected_flags;
    if (!in) {
      std::cerr << "unparsed line: " << line << "\n";
      return 1;
    }
    FpFormat fmt            = fmt_name == "f32" ? FpFormat::F32 : FpFormat::F64;
    unsigned flags          = 0;
    bool     integer_result = false;
    uint64_t seen;
    if (op == "add") {
      seen = fp_add(fmt, a, b, rm, flags);
    } else if (op == "sub") {
      seen = fp_sub(fmt, a, b, rm, flags);
    } else if (op == "mul") {
      seen = fp_mul(fmt, a, b, rm, flags);
    } else if (op == "fma") {
      seen = fp_fma(fmt, a, b, c, rm, flags);
    } else if (op == "div") {
      seen = fp_div(fmt, a, b, rm, flags);
    } else if (op == "sqrt") {
      seen = fp_sqrt(fmt, a, rm, flags);
    } else if (op == "narrow") {
      seen = fp_narrow(a, rm, flags);
      fmt  = FpFormat::F32;
    } else if (op.compare(0, 4, "f2i_") == 0 || op.compare(0, 4, "i2f_") == 0) {
      bool     is_signed = op[4] == 's';
      unsigned bits      = unsigned(std::stoul(op.substr(5)));
      if (op[0] == 'f') {
        seen = fp_to_int(fmt, a, bits, is_signed, rm, flags);
        integer_result = true;
      } else {
        seen = fp_from_int(fmt, a, bits, is_signed, rm, flags);
      }
    } else {
      std::cerr << "unknown operation: " << line << "\n";
      return 1;
    }
    cases++;

    // SoftFloat propagates NaN payloads where RISC-V returns the canonical NaN
    bool match = (seen == expected) ||
                 (!integer_result && fp_is_nan(fmt, seen) && fp_is_nan(fmt, expected));
    if (!match || flags != expected_flags) {
      if (failures < 20) {
        std::printf("mismatch %s: expected %llx flags %x, seen %llx flags %x\n", line.c_str(),
                    (unsigned long long)expected, expected_flags, (unsigned long long)seen, flags);
      }
      failures++;
    }
  }
  std::printf("fp sweep: %lu cases, %lu mismatches\n", cases, failures);
  return (cases == 0 || failures != 0) ? 1 : 0;
}

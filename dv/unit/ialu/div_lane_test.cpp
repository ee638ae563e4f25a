// ============================================================================
// div_lane_test.cpp
// Random test of the divide lane against a C++ model
// ============================================================================

#include <memory>

#include "Vncv_ialu_div_lane.h"
#include "lane_common.h"

struct DivCase {
  unsigned size, is_signed, remainder, active;
  uint64_t dividend, divisor;
};

// ----------------------------------------------------------------------------
// Reference model
// ----------------------------------------------------------------------------

// Inactive elements keep the dividend, as the lane returns its input there
static uint64_t div_model(const DivCase &c) {
  unsigned width = 8u << c.size;
  uint64_t result = c.dividend;
  for (unsigned k = 0; k < 64 / width; k++) {
    if (!((c.active >> k) & 1)) continue;
    uint64_t a = get_elem(c.dividend, width, k);
    uint64_t b = get_elem(c.divisor, width, k);
    uint64_t r;
    if (c.is_signed) {
      i128 sa = sext(a, width);
      i128 sb = sext(b, width);
      i128 smin = -(static_cast<i128>(1) << (width - 1));
      if (sb == 0) r = c.remainder ? a : ~0ull;
      else if (sa == smin && sb == -1) r = c.remainder ? 0 : a;
      else r = static_cast<uint64_t>(c.remainder ? sa % sb : sa / sb);
    } else {
      if (b == 0) r = c.remainder ? a : ~0ull;
      else r = c.remainder ? a % b : a / b;
    }
    result = put_elem(result, width, k, r);
  }
  return result;
}

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------

static DivCase random_div(Rng &rng) {
  DivCase c{};
  c.size = rng.below(4);
  c.is_signed = rng.below(2);
  c.remainder = rng.below(2);
  c.active = rng.below(4) ? 0xff : rng.below(256);
  c.dividend = operand(rng);
  c.divisor = operand(rng);
  // Small divisors, zero and minus one in some elements
  if (rng.below(4) == 0) c.divisor &= 0x0303030303030303ull;
  if (rng.below(8) == 0) c.divisor = ~0ull;
  if (rng.below(4) == 0) c.divisor >>= rng.below(64);
  return c;
}

static uint32_t pack_div(const DivCase &c) {
  return (c.size << 2) | (c.is_signed << 1) | c.remainder;
}

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------

int main(int argc, char **argv) {
  const unsigned long iterations = argc > 1 ? std::strtoul(argv[1], nullptr, 0) : 40000;
  Rng rng(0x3c3u);
  Checker check;
  auto dut = std::make_unique<Vncv_ialu_div_lane>();
  unsigned long cycles = 0;

  auto tick = [&] {
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
    cycles++;
  };

  dut->clk_i = 0;
  dut->rst_ni = 0;
  dut->abort_i = 0;
  dut->in_valid_i = 0;
  dut->out_ready_i = 0;
  dut->eval();
  dut->rst_ni = 1;
  dut->eval();

  unsigned long aborts = 0;
  for (unsigned long n = 0; n < iterations; n++) {
    DivCase c = random_div(rng);
    dut->ctrl_i = pack_div(c);
    dut->dividend_i = c.dividend;
    dut->divisor_i = c.divisor;
    dut->active_i = c.active;
    dut->in_valid_i = 1;
    dut->eval();
    check.expect(dut->in_ready_o, [&] { std::printf("divider not ready when idle\n"); });
    tick();
    dut->in_valid_i = 0;

    // An abort part way through must leave the lane idle and reusable
    bool abort = rng.below(16) == 0;
    unsigned abort_at = rng.below(40);
    unsigned waited = 0;
    unsigned limit = 8 * 40 + 16;
    while (!dut->out_valid_o && waited < limit) {
      if (abort && waited == abort_at) {
        dut->abort_i = 1;
        dut->eval();
        tick();
        dut->abort_i = 0;
        dut->eval();
        break;
      }
      dut->out_ready_i = rng.below(2);
      dut->eval();
      tick();
      waited++;
    }
    if (abort && !dut->out_valid_o && waited == abort_at) {
      aborts++;
      check.expect(dut->in_ready_o, [&] { std::printf("divider not idle after abort\n"); });
      continue;
    }
    check.expect(dut->out_valid_o, [&] { std::printf("divider watchdog expired\n"); });
    // Hold the result for a random number of cycles
    dut->out_ready_i = 0;
    for (unsigned hold = rng.below(3); hold > 0; hold--) tick();
    uint64_t expect = div_model(c);
    check.expect(dut->result_o == expect, [&] {
      std::printf("DIV size %u sgn %u rem %u act %02x a %016llx b %016llx: got %016llx expected "
                  "%016llx\n",
                  c.size, c.is_signed, c.remainder, c.active, (unsigned long long)c.dividend,
                  (unsigned long long)c.divisor, (unsigned long long)dut->result_o,
                  (unsigned long long)expect);
    });
    dut->out_ready_i = 1;
    dut->eval();
    tick();
    dut->out_ready_i = 0;
    dut->eval();
  }
  std::printf("div_lane_test: %lu aborts, %lu cycles\n", aborts, cycles);
  dut->final();
  return check.finish("div_lane_test");
}

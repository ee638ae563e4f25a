// ============================================================================
// mul_lane_test.cpp
// Random test of the multiply lane against a C++ model
// ============================================================================

#include <deque>
#include <memory>

#include "Vncv_ialu_mul_lane.h"
#include "lane_common.h"

enum MulPart { kLow, kHigh, kFrac };

struct MulCase {
  unsigned part, size, a_signed, b_signed, widen, accumulate, negate, vxrm;
  uint64_t a, b, addend;
};

// ----------------------------------------------------------------------------
// Reference model
// ----------------------------------------------------------------------------

static void mul_model(const MulCase &c, uint64_t &result, unsigned &saturate) {
  unsigned width = 8u << c.size;
  unsigned out_width = c.widen ? 2 * width : width;
  unsigned elements = c.widen ? 32 / width : 64 / width;
  result = 0;
  saturate = 0;
  for (unsigned k = 0; k < elements; k++) {
    uint64_t a = get_elem(c.a, width, k);
    uint64_t b = get_elem(c.b, width, k);
    i128 sa = c.a_signed ? static_cast<i128>(sext(a, width)) : static_cast<i128>(a);
    i128 sb = c.b_signed ? static_cast<i128>(sext(b, width)) : static_cast<i128>(b);
    u128 product = static_cast<u128>(sa) * static_cast<u128>(sb);
    uint64_t r = 0;
    if (c.widen) {
      u128 field_mask = (static_cast<u128>(1) << out_width) - 1;
      u128 addend = c.accumulate ? get_elem(c.addend, out_width, k) : 0;
      u128 sum = c.negate ? addend - product : addend + product;
      r = static_cast<uint64_t>(sum & field_mask);
    } else if (c.part == kLow) {
      uint64_t addend = c.accumulate ? get_elem(c.addend, width, k) : 0;
      r = c.negate ? addend - static_cast<uint64_t>(product)
                   : addend + static_cast<uint64_t>(product);
    } else if (c.part == kHigh) {
      r = static_cast<uint64_t>(product >> width);
    } else {
      i128 exact = sa * sb;
      i128 value = (exact >> (width - 1)) + round_increment(product, width - 1, c.vxrm);
      i128 smax = static_cast<i128>(width_mask(width - 1));
      if (value > smax) {
        value = smax;
        saturate |= 1u << k;
      }
      r = static_cast<uint64_t>(value);
    }
    result = put_elem(result, out_width, k, r);
  }
}

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------

static MulCase random_mul(Rng &rng) {
  MulCase c{};
  c.a = operand(rng);
  c.b = operand(rng);
  c.addend = operand(rng);
  c.vxrm = rng.below(4);
  switch (rng.below(5)) {
    case 0:  // vmul, vmulh, vmulhu, vmulhsu
      c.part = rng.below(2) ? kLow : kHigh;
      c.size = rng.below(4);
      c.a_signed = rng.below(2);
      c.b_signed = c.a_signed ? rng.below(2) : 0;
      break;
    case 1:  // vsmul
      c.part = kFrac;
      c.size = rng.below(4);
      c.a_signed = c.b_signed = 1;
      break;
    case 2:  // vmacc, vnmsac (vmadd, vnmsub differ only in routing)
      c.part = kLow;
      c.size = rng.below(4);
      c.accumulate = 1;
      c.negate = rng.below(2);
      c.a_signed = c.b_signed = rng.below(2);
      break;
    default:  // widening multiplies and multiply-adds
      c.part = kLow;
      c.size = rng.below(3);
      c.widen = 1;
      c.accumulate = rng.below(2);
      c.a_signed = rng.below(2);
      c.b_signed = rng.below(2);
      break;
  }
  return c;
}

static uint32_t pack_mul(const MulCase &c) {
  return (c.part << 9) | (c.size << 7) | (c.a_signed << 6) | (c.b_signed << 5) | (c.widen << 4) |
         (c.accumulate << 3) | (c.negate << 2) | c.vxrm;
}

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------

int main(int argc, char **argv) {
  const unsigned long iterations = argc > 1 ? std::strtoul(argv[1], nullptr, 0) : 200000;
  Rng rng(0x2b2u);
  Checker check;
  auto dut = std::make_unique<Vncv_ialu_mul_lane>();

  dut->clk_i = 0;
  dut->rst_ni = 0;
  dut->enable_i = 0;
  dut->eval();
  dut->rst_ni = 1;
  dut->eval();

  // Stalls hold the pipe, so the output follows the second accepted case back
  std::deque<MulCase> in_flight;
  for (unsigned long n = 0; n < iterations; n++) {
    MulCase c = random_mul(rng);
    bool enable = rng.below(8) != 0;
    dut->ctrl_i = pack_mul(c);
    dut->a_i = c.a;
    dut->b_i = c.b;
    dut->addend_i = c.addend;
    dut->enable_i = enable;
    dut->eval();

    if (in_flight.size() == 2) {
      const MulCase &o = in_flight.front();
      uint64_t expect_result;
      unsigned expect_sat;
      mul_model(o, expect_result, expect_sat);
      check.expect(dut->result_o == expect_result && dut->saturate_o == expect_sat, [&] {
        std::printf("MUL part %u size %u sgn %u/%u widen %u acc %u neg %u vxrm %u a %016llx b "
                    "%016llx c %016llx: got %016llx/%02x expected %016llx/%02x\n",
                    o.part, o.size, o.a_signed, o.b_signed, o.widen, o.accumulate, o.negate,
                    o.vxrm, (unsigned long long)o.a, (unsigned long long)o.b,
                    (unsigned long long)o.addend, (unsigned long long)dut->result_o,
                    dut->saturate_o, (unsigned long long)expect_result, expect_sat);
      });
    }

    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
    if (enable) {
      in_flight.push_back(c);
      if (in_flight.size() > 2) in_flight.pop_front();
    }
  }
  dut->final();
  return check.finish("mul_lane_test");
}

// ============================================================================
// alu_lane_test.cpp
// Random test of the ALU lane against a C++ model
// ============================================================================

#include <memory>

#include "Vncv_ialu_alu_lane.h"
#include "lane_common.h"

enum AluOp {
  kAdd, kSub, kRsub, kAdc, kSbc, kMadc, kMsbc, kAnd, kOr, kXor, kSll, kSrl, kSra,
  kSeq, kSne, kSltu, kSlt, kSleu, kSle, kSgtu, kSgt, kMinu, kMin, kMaxu, kMax,
  kMerge, kMove, kExt, kAluOps
};

enum FixOp {
  kSaddu, kSadd, kSsubu, kSsub, kAaddu, kAadd, kAsubu, kAsub, kSsrl, kSsra, kNclipu, kNclip,
  kFixOps
};

struct AluCase {
  unsigned op, size, src2_ext, src2_signed, src1_ext, src1_signed, use_mask, narrow;
  uint64_t src2, src1;
  unsigned mask;
};

struct FixCase {
  unsigned op, size, vxrm;
  uint64_t src2, src1;
};

// ----------------------------------------------------------------------------
// Reference model
// ----------------------------------------------------------------------------

static uint64_t extend_word(uint64_t word, unsigned width, unsigned factor, bool is_signed) {
  if (factor == 0) return word;
  unsigned narrow = width >> factor;
  uint64_t result = 0;
  for (unsigned k = 0; k < 64 / width; k++) {
    uint64_t value = get_elem(word, narrow, k);
    if (is_signed) value = static_cast<uint64_t>(sext(value, narrow));
    result = put_elem(result, width, k, value);
  }
  return result;
}

static void alu_model(const AluCase &c, uint64_t &result, unsigned &mask_out) {
  unsigned width = 8u << c.size;
  uint64_t wmask = width_mask(width);
  uint64_t opa = extend_word(c.src2, width, c.src2_ext, c.src2_signed);
  uint64_t opb = extend_word(c.src1, width, c.src1_ext ? 1 : 0, c.src1_signed);
  result = 0;
  mask_out = 0;
  for (unsigned k = 0; k < 64 / width; k++) {
    uint64_t a = get_elem(opa, width, k);
    uint64_t b = get_elem(opb, width, k);
    int64_t sa = sext(a, width);
    int64_t sb = sext(b, width);
    unsigned m = (c.mask >> k) & 1;
    unsigned carry = c.use_mask ? m : 0;
    unsigned shamt = static_cast<unsigned>(b & (width - 1));
    u128 wide_sum = static_cast<u128>(a) + b + carry;
    i128 wide_diff = static_cast<i128>(a) - static_cast<i128>(b) - carry;
    uint64_t r = 0;
    unsigned bit = 0;
    switch (c.op) {
      case kAdd: r = a + b; break;
      case kSub: r = a - b; break;
      case kRsub: r = b - a; break;
      case kAdc: r = a + b + carry; break;
      case kSbc: r = a - b - carry; break;
      case kMadc: bit = static_cast<unsigned>((wide_sum >> width) & 1); break;
      case kMsbc: bit = wide_diff < 0; break;
      case kAnd: r = a & b; break;
      case kOr: r = a | b; break;
      case kXor: r = a ^ b; break;
      case kSll: r = a << shamt; break;
      case kSrl: r = a >> shamt; break;
      case kSra: r = static_cast<uint64_t>(sa >> shamt); break;
      case kSeq: bit = a == b; break;
      case kSne: bit = a != b; break;
      case kSltu: bit = a < b; break;
      case kSlt: bit = sa < sb; break;
      case kSleu: bit = a <= b; break;
      case kSle: bit = sa <= sb; break;
      case kSgtu: bit = a > b; break;
      case kSgt: bit = sa > sb; break;
      case kMinu: r = a < b ? a : b; break;
      case kMin: r = sa < sb ? a : b; break;
      case kMaxu: r = a > b ? a : b; break;
      case kMax: r = sa > sb ? a : b; break;
      case kMerge: r = m ? b : a; break;
      case kMove: r = b; break;
      case kExt: r = a; break;
    }
    result = put_elem(result, width, k, r & wmask);
    mask_out |= bit << k;
  }
  if (c.narrow) {
    uint64_t packed = 0;
    for (unsigned k = 0; k < 64 / width; k++) {
      packed = put_elem(packed, width / 2, k, get_elem(result, width, k));
    }
    result = packed;
  }
}

static void fix_model(const FixCase &c, uint64_t &result, unsigned &saturate) {
  unsigned width = 8u << c.size;
  bool narrowing = c.op == kNclipu || c.op == kNclip;
  unsigned out_width = narrowing ? width / 2 : width;
  result = 0;
  saturate = 0;
  for (unsigned k = 0; k < 64 / width; k++) {
    uint64_t a = get_elem(c.src2, width, k);
    uint64_t b = narrowing ? get_elem(c.src1, width / 2, k) : get_elem(c.src1, width, k);
    i128 sa = sext(a, width);
    i128 sb = sext(b, width);
    i128 umax = static_cast<i128>(width_mask(out_width));
    i128 smax = static_cast<i128>(width_mask(out_width - 1));
    i128 smin = -smax - 1;
    unsigned shamt = static_cast<unsigned>(b & (width - 1));
    i128 v = 0;
    bool sat = false;
    switch (c.op) {
      case kSaddu: v = static_cast<i128>(a) + b; if (v > umax) { v = umax; sat = true; } break;
      case kSadd: v = sa + sb; break;
      case kSsubu: v = static_cast<i128>(a) - b; if (v < 0) { v = 0; sat = true; } break;
      case kSsub: v = sa - sb; break;
      case kAaddu: v = static_cast<i128>(a) + b; break;
      case kAadd: v = sa + sb; break;
      case kAsubu: v = static_cast<i128>(a) - b; break;
      case kAsub: v = sa - sb; break;
      case kSsrl: case kNclipu: v = a; break;
      case kSsra: case kNclip: v = sa; break;
    }
    if (c.op == kSadd || c.op == kSsub) {
      if (v > smax) { v = smax; sat = true; }
      if (v < smin) { v = smin; sat = true; }
    }
    if (c.op >= kAaddu && c.op <= kAsub) {
      v = (v >> 1) + round_increment(static_cast<u128>(v), 1, c.vxrm);
    }
    if (c.op >= kSsrl) {
      v = (v >> shamt) + round_increment(static_cast<u128>(v), shamt, c.vxrm);
    }
    if (c.op == kNclipu && v > umax) { v = umax; sat = true; }
    if (c.op == kNclip) {
      if (v > smax) { v = smax; sat = true; }
      if (v < smin) { v = smin; sat = true; }
    }
    result = put_elem(result, out_width, k, static_cast<uint64_t>(v));
    saturate |= static_cast<unsigned>(sat) << k;
  }
}

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------

static AluCase random_alu(Rng &rng) {
  AluCase c{};
  c.src2 = operand(rng);
  c.src1 = operand(rng);
  c.mask = rng.below(256);
  switch (rng.below(5)) {
    case 0:  // widening add and subtract, vv and wv forms
      c.op = rng.below(2) ? kAdd : kSub;
      c.size = 1 + rng.below(3);
      c.src2_ext = rng.below(2);
      c.src1_ext = 1;
      c.src2_signed = c.src1_signed = rng.below(2);
      break;
    case 1:  // vzext and vsext
      c.op = kExt;
      c.size = 1 + rng.below(3);
      c.src2_ext = 1 + rng.below(c.size);
      c.src2_signed = rng.below(2);
      break;
    case 2:  // narrowing shifts
      c.op = rng.below(2) ? kSrl : kSra;
      c.size = 1 + rng.below(3);
      c.src1_ext = 1;
      c.narrow = 1;
      break;
    default:
      c.op = rng.below(kAluOps);
      c.size = rng.below(4);
      c.use_mask = rng.below(2);
      break;
  }
  return c;
}

static FixCase random_fix(Rng &rng) {
  FixCase c{};
  c.op = rng.below(kFixOps);
  c.size = (c.op == kNclipu || c.op == kNclip) ? 1 + rng.below(3) : rng.below(4);
  c.vxrm = rng.below(4);
  c.src2 = operand(rng);
  c.src1 = rng.below(4) ? operand(rng) : (rng.next() & 0x0707070707070707ull);
  return c;
}

static uint32_t pack_alu(const AluCase &c) {
  return (c.op << 9) | (c.size << 7) | (c.src2_ext << 5) | (c.src2_signed << 4) |
         (c.src1_ext << 3) | (c.src1_signed << 2) | (c.use_mask << 1) | c.narrow;
}

static uint32_t pack_fix(const FixCase &c) { return (c.op << 4) | (c.size << 2) | c.vxrm; }

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------

int main(int argc, char **argv) {
  const unsigned long iterations = argc > 1 ? std::strtoul(argv[1], nullptr, 0) : 200000;
  Rng rng(0x1a1u);
  Checker check;
  auto dut = std::make_unique<Vncv_ialu_alu_lane>();

  dut->clk_i = 0;
  dut->rst_ni = 0;
  dut->fix_enable_i = 0;
  dut->eval();
  dut->rst_ni = 1;
  dut->eval();

  FixCase pending{};
  bool have_pending = false;
  for (unsigned long n = 0; n < iterations; n++) {
    AluCase a = random_alu(rng);
    FixCase f = random_fix(rng);

    dut->alu_ctrl_i = pack_alu(a);
    dut->alu_src2_i = a.src2;
    dut->alu_src1_i = a.src1;
    dut->alu_mask_i = a.mask;
    dut->fix_enable_i = 1;
    dut->fix_ctrl_i = pack_fix(f);
    dut->fix_src2_i = f.src2;
    dut->fix_src1_i = f.src1;
    dut->eval();

    uint64_t expect_result;
    unsigned expect_mask;
    alu_model(a, expect_result, expect_mask);
    check.expect(dut->alu_result_o == expect_result && dut->alu_mask_o == expect_mask, [&] {
      std::printf("ALU op %u size %u ext %u/%u sgn %u/%u um %u nar %u a %016llx b %016llx m %02x: "
                  "got %016llx/%02x expected %016llx/%02x\n",
                  a.op, a.size, a.src2_ext, a.src1_ext, a.src2_signed, a.src1_signed, a.use_mask,
                  a.narrow, (unsigned long long)a.src2, (unsigned long long)a.src1, a.mask,
                  (unsigned long long)dut->alu_result_o, dut->alu_mask_o,
                  (unsigned long long)expect_result, expect_mask);
    });

    // Stage 2 output belongs to the case captured at the previous edge
    if (have_pending) {
      unsigned expect_sat;
      fix_model(pending, expect_result, expect_sat);
      check.expect(dut->fix_result_o == expect_result && dut->fix_saturate_o == expect_sat, [&] {
        std::printf("FIX op %u size %u vxrm %u a %016llx b %016llx: got %016llx/%02x expected "
                    "%016llx/%02x\n",
                    pending.op, pending.size, pending.vxrm, (unsigned long long)pending.src2,
                    (unsigned long long)pending.src1, (unsigned long long)dut->fix_result_o,
                    dut->fix_saturate_o, (unsigned long long)expect_result, expect_sat);
      });
    }

    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
    pending = f;
    have_pending = true;
  }
  dut->final();
  return check.finish("alu_lane_test");
}

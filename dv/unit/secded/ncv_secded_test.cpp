// ============================================================================
// ncv_secded_test.cpp
// Single, double and poison checks of the SECDED code
// ============================================================================

#include <bitset>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <vector>

#include "Vncv_secded_tb.h"
#include "verilated.h"

namespace {

constexpr unsigned kDataBits = 64;
constexpr unsigned kCodeBits = 72;
constexpr uint8_t kPoison = 0xff;
constexpr uint64_t kSeed = 0x5ecded72ULL;
constexpr unsigned kSingleWords = 256;
constexpr unsigned kDoubleWords = 16;

// ----------------------------------------------------------------------------
// Independent model of the code
// ----------------------------------------------------------------------------
// The columns are rebuilt from the construction rule rather than copied from
// the RTL table: every weight-3 byte in ascending order, then the eight left
// rotations of 0x1f. Check bit k has column 1 << k.
struct Code {
  uint8_t column[kCodeBits];

  Code() {
    unsigned index = 0;
    for (unsigned value = 0; value < 256; value++)
      if (std::bitset<8>(value).count() == 3) column[index++] = static_cast<uint8_t>(value);
    for (unsigned rotate = 0; rotate < 8; rotate++)
      column[index++] = static_cast<uint8_t>(((0x1fu << rotate) | (0x1fu >> (8 - rotate))) & 0xff);
    for (unsigned check = 0; check < 8; check++) column[kDataBits + check] = static_cast<uint8_t>(1u << check);
  }

  uint8_t check_bits(uint64_t data) const {
    uint8_t check = 0;
    for (unsigned bit = 0; bit < kDataBits; bit++)
      if ((data >> bit) & 1) check ^= column[bit];
    return check;
  }
};

struct Word {
  uint64_t data;
  uint8_t check;

  void flip(unsigned bit) {
    if (bit < kDataBits)
      data ^= uint64_t{1} << bit;
    else
      check ^= static_cast<uint8_t>(1u << (bit - kDataBits));
  }
};

struct Result {
  uint64_t data;
  bool corrected;
  bool uncorrectable;
  bool poison;
};

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vncv_secded_tb{context}) {}
  ~Bench() { dut_->final(); }

  Word encode(uint64_t data, bool poison) {
    dut_->enc_data_i = data;
    dut_->enc_poison_i = poison;
    dut_->eval();
    const uint64_t code_data = (uint64_t{dut_->enc_code_o[1]} << 32) | dut_->enc_code_o[0];
    const uint8_t code_check = static_cast<uint8_t>(dut_->enc_code_o[2] & 0xff);
    return Word{code_data, code_check};
  }

  Result decode(const Word& word) {
    dut_->dec_code_i[0] = static_cast<uint32_t>(word.data);
    dut_->dec_code_i[1] = static_cast<uint32_t>(word.data >> 32);
    dut_->dec_code_i[2] = word.check;
    dut_->eval();
    const uint64_t data = (uint64_t{dut_->dec_data_o});
    return Result{data, dut_->dec_corrected_o != 0, dut_->dec_uncorrectable_o != 0, dut_->dec_poison_o != 0};
  }

  void expect(bool condition, const char* what, uint64_t data, int first, int second) {
    checks_++;
    if (condition) return;
    if (errors_ < 20) std::printf("ERROR: %s (data %016lx, bits %d %d)\n", what, data, first, second);
    errors_++;
  }

  unsigned long checks() const { return checks_; }
  unsigned long errors() const { return errors_; }

 private:
  std::unique_ptr<Vncv_secded_tb> dut_;
  unsigned long checks_ = 0;
  unsigned long errors_ = 0;
};

}  // namespace

// ----------------------------------------------------------------------------
// Test sequence
// ----------------------------------------------------------------------------
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get());
  const Code code;
  std::mt19937_64 rng(kSeed);

  std::vector<uint64_t> words = {0, ~uint64_t{0}, 0x5555555555555555ULL, 0xaaaaaaaaaaaaaaaaULL};
  for (unsigned bit = 0; bit < kDataBits; bit++) words.push_back(uint64_t{1} << bit);
  while (words.size() < kSingleWords) words.push_back(rng());

  // Encoding and clean decode
  for (uint64_t data : words) {
    const Word word = bench.encode(data, false);
    bench.expect(word.data == data, "encoder changed data bits", data, -1, -1);
    bench.expect(word.check == code.check_bits(data), "check bits differ from model", data, -1, -1);
    const Result result = bench.decode(word);
    bench.expect(result.data == data && !result.corrected && !result.uncorrectable && !result.poison,
                 "clean word not decoded clean", data, -1, -1);
  }

  // Every single-bit error is corrected
  for (uint64_t data : words) {
    const Word clean = bench.encode(data, false);
    for (unsigned bit = 0; bit < kCodeBits; bit++) {
      Word word = clean;
      word.flip(bit);
      const Result result = bench.decode(word);
      bench.expect(result.data == data && result.corrected && !result.uncorrectable && !result.poison,
                   "single error not corrected", data, static_cast<int>(bit), -1);
    }
  }

  // Every double-bit error is detected, and only the complementary pairs alias
  // to poison
  unsigned long aliased_pairs = 0;
  for (unsigned sample = 0; sample < kDoubleWords; sample++) {
    const uint64_t data = words[sample * (kSingleWords / kDoubleWords)];
    const Word clean = bench.encode(data, false);
    for (unsigned first = 0; first < kCodeBits; first++) {
      for (unsigned second = first + 1; second < kCodeBits; second++) {
        Word word = clean;
        word.flip(first);
        word.flip(second);
        const bool alias = (code.column[first] ^ code.column[second]) == kPoison;
        if (alias && sample == 0) aliased_pairs++;
        const Result result = bench.decode(word);
        bench.expect(!result.corrected, "double error reported as corrected", data, static_cast<int>(first),
                     static_cast<int>(second));
        bench.expect(result.uncorrectable == !alias && result.poison == alias, "double error misclassified", data,
                     static_cast<int>(first), static_cast<int>(second));
      }
    }
  }
  bench.expect(aliased_pairs == 8, "expected eight double-error pairs aliasing to poison", aliased_pairs, -1, -1);

  // Poisoned words decode as poison with the data intact
  for (uint64_t data : words) {
    const Word word = bench.encode(data, true);
    bench.expect(word.data == data, "poison changed data bits", data, -1, -1);
    bench.expect(word.check == static_cast<uint8_t>(code.check_bits(data) ^ kPoison), "poison pattern differs", data,
                 -1, -1);
    const Result result = bench.decode(word);
    bench.expect(result.data == data && result.poison && !result.corrected && !result.uncorrectable,
                 "poisoned word not decoded as poison", data, -1, -1);
  }

  // A poisoned word with one more flip is never reported clean
  unsigned long poison_lost = 0;
  for (uint64_t data : words) {
    const Word poisoned = bench.encode(data, true);
    for (unsigned bit = 0; bit < kCodeBits; bit++) {
      Word word = poisoned;
      word.flip(bit);
      const Result result = bench.decode(word);
      bench.expect(result.corrected || result.uncorrectable || result.poison, "poisoned word with a flip read clean",
                   data, static_cast<int>(bit), -1);
      if (!result.poison && !result.uncorrectable && data == words[0]) poison_lost++;
    }
  }

  std::printf("%lu checks, %lu double-error pairs alias to poison, %lu of %u flips on a poisoned word miscorrect\n",
              bench.checks(), aliased_pairs, poison_lost, kCodeBits);
  if (bench.errors() != 0) {
    std::printf("FAIL: %lu errors\n", bench.errors());
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}

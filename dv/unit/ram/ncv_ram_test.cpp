// ============================================================================
// ncv_ram_test.cpp
// Random and bit-flip test of the RAM wrapper
// ============================================================================

#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vncv_ram_tb.h"
#include "verilated.h"
#include "verilated_vpi.h"
#include "vpi_user.h"

namespace {

// ----------------------------------------------------------------------------
// Configurations, as instantiated in ncv_ram_tb
// ----------------------------------------------------------------------------
struct Config {
  unsigned depth;
  unsigned width;
};

constexpr unsigned kConfigs = 5;
constexpr unsigned kMaxWidth = 288;
constexpr unsigned kRowWords = kMaxWidth / 32;
constexpr unsigned kAddrWidth = 9;
constexpr Config kConfig[kConfigs] = {{32, 72}, {64, 288}, {128, 64}, {512, 64}, {8, 288}};

constexpr unsigned kCycles = 20000;
constexpr uint64_t kSeed = 0x5eedf00dULL;

using Row = std::array<uint32_t, kRowWords>;

// ----------------------------------------------------------------------------
// Port packing
// ----------------------------------------------------------------------------
void put_row(VlWide<kConfigs * kRowWords>& port, unsigned config, const Row& row) {
  for (unsigned word = 0; word < kRowWords; word++) port[config * kRowWords + word] = row[word];
}

Row get_row(const VlWide<kConfigs * kRowWords>& port, unsigned config) {
  Row row{};
  for (unsigned word = 0; word < kRowWords; word++) row[word] = port[config * kRowWords + word];
  return row;
}

void put_addr(QData& port, unsigned config, unsigned addr) {
  const QData mask = (QData{1} << kAddrWidth) - 1;
  port = (port & ~(mask << (config * kAddrWidth))) | (QData{addr} << (config * kAddrWidth));
}

Row random_row(std::mt19937_64& rng, unsigned width) {
  Row row{};
  for (unsigned word = 0; word < kRowWords; word++) {
    const unsigned low = word * 32;
    if (low >= width) break;
    uint32_t value = static_cast<uint32_t>(rng());
    if (width - low < 32) value &= (1u << (width - low)) - 1;
    row[word] = value;
  }
  return row;
}

std::string hex(const Row& row) {
  std::string text;
  char buffer[12];
  for (unsigned word = kRowWords; word-- > 0;) {
    std::snprintf(buffer, sizeof buffer, "%08x", row[word]);
    text += buffer;
  }
  return text;
}

// ----------------------------------------------------------------------------
// Reference model
// ----------------------------------------------------------------------------
struct Model {
  std::vector<Row> mem;
  std::vector<bool> written;
  Row out{};
  bool out_known = false;
};

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vncv_ram_tb{context}) {
    for (unsigned config = 0; config < kConfigs; config++) {
      model_[config].mem.resize(kConfig[config].depth);
      model_[config].written.assign(kConfig[config].depth, false);
    }
    dut_->clk_i = 0;
    dut_->rd_en_i = 0;
    dut_->wr_en_i = 0;
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  // One clock edge with the given per-configuration requests
  void step(const bool rd_en[], const unsigned rd_addr[], const bool wr_en[], const unsigned wr_addr[],
            const Row wr_data[]) {
    dut_->rd_en_i = 0;
    dut_->wr_en_i = 0;
    for (unsigned config = 0; config < kConfigs; config++) {
      dut_->rd_en_i |= rd_en[config] << config;
      dut_->wr_en_i |= wr_en[config] << config;
      put_addr(dut_->rd_addr_i, config, rd_addr[config]);
      put_addr(dut_->wr_addr_i, config, wr_addr[config]);
      put_row(dut_->wr_data_i, config, wr_data[config]);
    }
    dut_->clk_i = 0;
    dut_->eval();
    dut_->clk_i = 1;
    dut_->eval();
    VerilatedVpi::callValueCbs();

    for (unsigned config = 0; config < kConfigs; config++) {
      Model& model = model_[config];
      if (rd_en[config]) {
        model.out = model.mem[rd_addr[config]];
        model.out_known = model.written[rd_addr[config]];
        if (wr_en[config] && wr_addr[config] == rd_addr[config] && model.out_known) collisions_[config]++;
      }
      if (wr_en[config]) {
        model.mem[wr_addr[config]] = wr_data[config];
        model.written[wr_addr[config]] = true;
      }
    }
    check();
  }

  void check() {
    for (unsigned config = 0; config < kConfigs; config++) {
      const Model& model = model_[config];
      if (!model.out_known) continue;
      const Row got = get_row(dut_->rd_data_o, config);
      checks_[config]++;
      if (got != model.out) {
        if (errors_ < 10)
          std::printf("ERROR: config %u (%ux%u) cycle %lu read %s expected %s\n", config, kConfig[config].depth,
                      kConfig[config].width, cycle_, hex(got).c_str(), hex(model.out).c_str());
        errors_++;
      }
    }
    cycle_++;
  }

  Model& model(unsigned config) { return model_[config]; }
  unsigned long checks(unsigned config) const { return checks_[config]; }
  unsigned long collisions(unsigned config) const { return collisions_[config]; }
  unsigned long errors() const { return errors_; }
  void fail(const char* message) {
    std::printf("ERROR: %s\n", message);
    errors_++;
  }

 private:
  std::unique_ptr<Vncv_ram_tb> dut_;
  Model model_[kConfigs];
  unsigned long checks_[kConfigs] = {};
  unsigned long collisions_[kConfigs] = {};
  unsigned long errors_ = 0;
  unsigned long cycle_ = 0;
};

// ----------------------------------------------------------------------------
// Bit flip through VPI, as the top-level harness injects errors
// ----------------------------------------------------------------------------
bool flip_macro_bit(const std::string& macro, unsigned row, unsigned bit) {
  const std::string name = "TOP.ncv_ram_tb." + macro + ".mem";
  vpiHandle array = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
  if (!array) {
    std::printf("ERROR: no VPI handle for %s\n", name.c_str());
    return false;
  }
  vpiHandle word = vpi_handle_by_index(array, static_cast<PLI_INT32>(row));
  if (!word) {
    std::printf("ERROR: no VPI handle for %s[%u]\n", name.c_str(), row);
    return false;
  }
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(word, &value);
  value.value.vector[bit / 32].aval ^= 1u << (bit % 32);
  vpi_put_value(word, &value, nullptr, vpiNoDelay);
  return true;
}

}  // namespace

// ----------------------------------------------------------------------------
// Test sequence
// ----------------------------------------------------------------------------
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get());
  std::mt19937_64 rng(kSeed);

  bool rd_en[kConfigs];
  bool wr_en[kConfigs];
  unsigned rd_addr[kConfigs];
  unsigned wr_addr[kConfigs];
  Row wr_data[kConfigs];

  // Random traffic with forced same-row read and write
  for (unsigned cycle = 0; cycle < kCycles; cycle++) {
    for (unsigned config = 0; config < kConfigs; config++) {
      const unsigned depth = kConfig[config].depth;
      rd_en[config] = (rng() % 100) < 70;
      wr_en[config] = (rng() % 100) < 60;
      rd_addr[config] = rng() % depth;
      wr_addr[config] = (rng() % 4 == 0) ? rd_addr[config] : rng() % depth;
      wr_data[config] = random_row(rng, kConfig[config].width);
    }
    bench.step(rd_en, rd_addr, wr_en, wr_addr, wr_data);
  }

  // Flipped bits read back through the wrapper
  struct Flip {
    unsigned config;
    const char* macro;
    unsigned row;
    unsigned macro_row;
    unsigned macro_bit;
    unsigned data_bit;
  };
  const Flip flips[] = {
      {0, "gen_ram[0].u_ram.gen_bank[0].gen_column[1].gen_32x46.u_macro", 5, 5, 14, 60},
      {1, "gen_ram[1].u_ram.gen_bank[0].gen_column[4].gen_64x64.u_macro", 40, 40, 31, 287},
      {3, "gen_ram[3].u_ram.gen_bank[2].gen_column[0].gen_128x64.u_macro", 300, 44, 3, 3},
      {4, "gen_ram[4].u_ram.gen_bank[0].gen_column[6].gen_32x46.u_macro", 7, 7, 5, 281},
  };
  for (const Flip& flip : flips) {
    if (!bench.model(flip.config).written[flip.row]) {
      bench.fail("flip target row never written");
      continue;
    }
    if (!flip_macro_bit(flip.macro, flip.macro_row, flip.macro_bit)) {
      bench.fail("bit flip failed");
      continue;
    }
    bench.model(flip.config).mem[flip.row][flip.data_bit / 32] ^= 1u << (flip.data_bit % 32);
    for (unsigned config = 0; config < kConfigs; config++) {
      rd_en[config] = config == flip.config;
      wr_en[config] = false;
      rd_addr[config] = flip.row;
      wr_addr[config] = 0;
      wr_data[config] = Row{};
    }
    const unsigned long before = bench.errors();
    bench.step(rd_en, rd_addr, wr_en, wr_addr, wr_data);
    if (bench.errors() != before) bench.fail("flipped bit not seen at the read port");
  }

  // Summary
  bool covered = true;
  for (unsigned config = 0; config < kConfigs; config++) {
    std::printf("config %u: %4ux%-3u  %6lu reads checked, %5lu same-row read and write\n", config,
                kConfig[config].depth, kConfig[config].width, bench.checks(config), bench.collisions(config));
    if (bench.checks(config) < kCycles / 2 || bench.collisions(config) == 0) covered = false;
  }
  if (!covered) bench.fail("too few checked reads or no same-row collisions");

  if (bench.errors() != 0) {
    std::printf("FAIL: %lu errors\n", bench.errors());
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}

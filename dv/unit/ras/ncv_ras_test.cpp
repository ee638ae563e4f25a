// ============================================================================
// ncv_ras_test.cpp
// Register, counter, log and interrupt test of the RAS block
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>

#include "Vncv_ras_tb.h"
#include "ncv_ras_regs.h"
#include "verilated.h"

namespace {

// ----------------------------------------------------------------------------
// Register map, from the RAS register table
// ----------------------------------------------------------------------------
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegIrqEnable = 0x004;
constexpr uint32_t kRegIrqStatus = 0x008;
constexpr uint32_t kRegWdogLimit = 0x00c;
constexpr uint32_t kRegQuarantined = 0x010;
constexpr uint32_t kRegLogStatus = 0x020;
constexpr uint32_t kRegLogLoc = 0x024;
constexpr uint32_t kRegLogAddrLo = 0x028;
constexpr uint32_t kRegLogAddrHi = 0x02c;
constexpr uint32_t kRegCountBase = 0x040;

constexpr uint32_t kIdValue = 0x4e430100;
constexpr uint32_t kWdogReset = 0x100;
constexpr unsigned kClasses = 11;
constexpr unsigned kPorts = 8;
constexpr unsigned kCountMask = 0xf;  // errors of one class in one event
constexpr uint32_t kClassMask = (1u << kClasses) - 1;
constexpr uint32_t kCountMax = 0xffff;
constexpr uint64_t kAddrMask = (uint64_t{1} << 56) - 1;
constexpr uint64_t kSeed = 0x4a5b0001ULL;

// The software header must agree with the table this test is written from
static_assert(NCV_RAS_ID_OFFSET == kRegId, "ID offset");
static_assert(NCV_RAS_IRQ_ENABLE_OFFSET == kRegIrqEnable, "IRQ_ENABLE offset");
static_assert(NCV_RAS_IRQ_STATUS_OFFSET == kRegIrqStatus, "IRQ_STATUS offset");
static_assert(NCV_RAS_WDOG_LIMIT_OFFSET == kRegWdogLimit, "WDOG_LIMIT offset");
static_assert(NCV_RAS_QUARANTINED_OFFSET == kRegQuarantined, "QUARANTINED offset");
static_assert(NCV_RAS_LOG_STATUS_OFFSET == kRegLogStatus, "LOG_STATUS offset");
static_assert(NCV_RAS_LOG_LOC_OFFSET == kRegLogLoc, "LOG_LOC offset");
static_assert(NCV_RAS_LOG_ADDR_LO_OFFSET == kRegLogAddrLo, "LOG_ADDR_LO offset");
static_assert(NCV_RAS_LOG_ADDR_HI_OFFSET == kRegLogAddrHi, "LOG_ADDR_HI offset");
static_assert(NCV_RAS_COUNT_OFFSET(0) == kRegCountBase, "COUNT offset");
static_assert(NCV_RAS_ID_VALUE == kIdValue, "ID value");
static_assert(NCV_RAS_WDOG_LIMIT_RESET == kWdogReset, "WDOG_LIMIT reset");
static_assert(NCV_RAS_NUM_CLASSES == kClasses, "class count");
static_assert(NCV_RAS_CLASS_MASK == kClassMask, "class mask");
static_assert(NCV_RAS_COUNT_MASK == kCountMax, "counter width");

bool mapped(uint32_t addr) {
  if (addr & 3) return false;
  switch (addr) {
    case kRegId:
    case kRegIrqEnable:
    case kRegIrqStatus:
    case kRegWdogLimit:
    case kRegQuarantined:
    case kRegLogStatus:
    case kRegLogLoc:
    case kRegLogAddrLo:
    case kRegLogAddrHi:
      return true;
    default:
      return addr >= kRegCountBase && addr < kRegCountBase + 4 * kClasses;
  }
}

// ----------------------------------------------------------------------------
// Stimulus of one cycle
// ----------------------------------------------------------------------------
// cls and count are the logged class, second_cls and second_count another
// class of the same port and cycle (second_count zero for none)
struct Event {
  bool valid = false;
  unsigned cls = 0;
  unsigned count = 0;
  uint32_t loc = 0;
  uint64_t addr = 0;
  unsigned second_cls = 0;
  unsigned second_count = 0;
};

struct Apb {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
};

struct Inputs {
  Apb apb;
  std::array<Event, kPorts> events{};
  uint32_t quarantined = 0;
};

// ----------------------------------------------------------------------------
// Reference model, cycle by cycle from the register table
// ----------------------------------------------------------------------------
// Events are registered on entry, so an event presented in cycle t changes
// the registers at the end of cycle t + 1. Read data is taken in the access
// phase from the registers of that cycle, and writes take effect at the end
// of the access phase.
struct Model {
  uint32_t enable = 0;
  uint32_t status = 0;
  uint32_t wdog = kWdogReset;
  std::array<uint32_t, kClasses> count{};
  bool log_valid = false;
  bool log_overflow = false;
  uint32_t log_class = 0;
  uint32_t log_loc = 0;
  uint64_t log_addr = 0;
  std::array<Event, kPorts> events_q{};
  uint32_t quarantined_q = 0;



  uint32_t read(uint32_t addr) const {
    if (!mapped(addr)) return 0;
    switch (addr) {
      case kRegId:
        return kIdValue;
      case kRegIrqEnable:
        return enable;
      case kRegIrqStatus:
        return status;
      case kRegWdogLimit:
        return wdog;
      case kRegQuarantined:
        return quarantined_q;
      case kRegLogStatus:
        return (log_valid ? 1u : 0u) | (log_overflow ? 2u : 0u) | (log_class << 8);
      case kRegLogLoc:
        return log_loc;
      case kRegLogAddrLo:
        return static_cast<uint32_t>(log_addr);
      case kRegLogAddrHi:
        return static_cast<uint32_t>(log_addr >> 32);
      default:
        return count[(addr - kRegCountBase) / 4];
    }
  }

  bool irq() const { return (status & enable) != 0; }

  void clock(const Inputs& in) {
    const Apb& apb = in.apb;
    const bool setup = apb.psel && !apb.penable;
    const bool write = apb.psel && apb.penable && apb.pwrite;
    uint32_t mask = 0;
    for (unsigned byte = 0; byte < 4; byte++)
      if ((apb.pstrb >> byte) & 1) mask |= 0xffu << (8 * byte);
    const uint32_t data = apb.pwdata & mask;
    auto merge = [&](uint32_t old, uint32_t width_mask) { return ((old & ~mask) | data) & width_mask; };

    std::array<uint32_t, kClasses> inc{};
    uint32_t hit = 0;
    for (const Event& event : events_q) {
      if (!event.valid) continue;
      inc[event.cls] += event.count;
      hit |= 1u << event.cls;
      if (event.second_count == 0) continue;
      inc[event.second_cls] += event.second_count;
      hit |= 1u << event.second_cls;
    }

    for (unsigned cls = 0; cls < kClasses; cls++) {
      uint32_t base = count[cls];
      if (write && apb.paddr == kRegCountBase + 4 * cls) base = merge(count[cls], kCountMax);
      count[cls] = std::min(base + inc[cls], kCountMax);
    }

    if (write && apb.paddr == kRegIrqEnable) enable = merge(enable, kClassMask);
    if (write && apb.paddr == kRegIrqStatus) status &= ~data;
    status = (status | hit) & kClassMask;
    if (write && apb.paddr == kRegWdogLimit) wdog = merge(wdog, 0xffff);

    const bool clear = write && apb.paddr == kRegLogStatus && (data & 1);
    int first = -1;
    unsigned valid_events = 0;
    for (unsigned port = 0; port < kPorts; port++) {
      if (!events_q[port].valid) continue;
      if (first < 0) first = static_cast<int>(port);
      valid_events++;
    }
    if (!log_valid || clear) {
      log_valid = first >= 0;
      log_overflow = valid_events > 1 ||
                     (first >= 0 && (events_q[first].count > 1 || events_q[first].second_count != 0));
      if (first >= 0) {
        log_class = events_q[first].cls;
        log_loc = events_q[first].loc;
        log_addr = events_q[first].addr;
      }
    } else if (first >= 0) {
      log_overflow = true;
    }

    events_q = in.events;
    quarantined_q = in.quarantined;
  }
};

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vncv_ras_tb{context}), rng_(kSeed) {}
  ~Bench() { dut_->final(); }

  void reset() {
    dut_->rst_ni = 0;
    apply(Inputs{});
    dut_->clk_i = 0;
    dut_->eval();
    for (int cycle = 0; cycle < 3; cycle++) {
      dut_->clk_i = 1;
      dut_->eval();
      dut_->clk_i = 0;
      dut_->eval();
    }
    dut_->rst_ni = 1;
    dut_->eval();
    model_ = Model{};
  }

  // Drive one cycle, compare outputs, then clock both
  void cycle(Inputs in) {
    if (event_rate_ > 0) random_events(in);
    apply(in);
    dut_->eval();
    const bool access = in.apb.psel && in.apb.penable;
    expect(dut_->pready_o == 1, "pready low");
    expect(dut_->irq_o == model_.irq(), "irq differs from model");
    expect(dut_->wdog_limit_o == model_.wdog, "watchdog limit output differs");
    if (access) {
      const uint32_t expect_rdata = in.apb.pwrite ? 0 : model_.read(in.apb.paddr);
      expect(dut_->pslverr_o == !mapped(in.apb.paddr), "pslverr differs from model");
      if (!in.apb.pwrite && dut_->prdata_o != expect_rdata) {
        std::printf("       read of %03x returned %08x, model %08x\n", in.apb.paddr, dut_->prdata_o, expect_rdata);
        expect(false, "prdata differs from model");
      }
      last_rdata_ = dut_->prdata_o;
      last_slverr_ = dut_->pslverr_o;
    } else {
      expect(dut_->pslverr_o == 0, "pslverr outside the access phase");
    }
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    model_.clock(in);
    cycles_++;
  }

  uint32_t read(uint32_t addr, bool* slverr = nullptr) {
    transfer(addr, false, 0, 0xf);
    if (slverr) *slverr = last_slverr_;
    return last_rdata_;
  }

  bool write(uint32_t addr, uint32_t data, uint32_t strb = 0xf) {
    transfer(addr, true, data, strb);
    return last_slverr_;
  }

  void idle(unsigned cycles) {
    for (unsigned index = 0; index < cycles; index++) cycle(Inputs{});
  }

  void expect(bool condition, const char* what) {
    checks_++;
    if (condition) return;
    if (errors_ < 20) std::printf("ERROR: cycle %lu: %s\n", cycles_, what);
    errors_++;
  }

  void expect_eq(uint32_t got, uint32_t expected, const char* what) {
    checks_++;
    if (got == expected) return;
    if (errors_ < 20) std::printf("ERROR: cycle %lu: %s: got %08x expected %08x\n", cycles_, what, got, expected);
    errors_++;
  }

  void set_event_rate(unsigned percent) { event_rate_ = percent; }
  void set_quarantined(uint32_t level) { quarantined_level_ = level; }
  Model& model() { return model_; }
  Vncv_ras_tb& dut() { return *dut_; }
  std::mt19937_64& rng() { return rng_; }
  unsigned long checks() const { return checks_; }
  unsigned long errors() const { return errors_; }

 private:
  void transfer(uint32_t addr, bool write, uint32_t data, uint32_t strb) {
    Inputs in;
    in.quarantined = quarantined_level_;
    in.apb = Apb{true, false, write, addr, data, strb};
    cycle(in);
    in.apb.penable = true;
    cycle(in);
  }

  void random_events(Inputs& in) {
    for (Event& event : in.events) {
      if (rng_() % 100 >= event_rate_) continue;
      event.valid = true;
      event.cls = rng_() % kClasses;
      event.count = 1 + rng_() % kCountMask;
      event.loc = rng_() & 0xffff;
      event.addr = rng_() & kAddrMask;
      if (rng_() % 2) {
        event.second_cls = (event.cls + 1 + rng_() % (kClasses - 1)) % kClasses;
        event.second_count = 1 + rng_() % kCountMask;
      }
    }
    in.quarantined = rng_() % 65;
  }

  void apply(const Inputs& in) {
    dut_->psel_i = in.apb.psel;
    dut_->penable_i = in.apb.penable;
    dut_->pwrite_i = in.apb.pwrite;
    dut_->paddr_i = in.apb.paddr;
    dut_->pwdata_i = in.apb.pwdata;
    dut_->pstrb_i = in.apb.pstrb;
    dut_->event_valid_i = 0;
    dut_->event_class_i = 0;
    dut_->event_count_i = 0;
    dut_->event_second_class_i = 0;
    dut_->event_second_count_i = 0;
    for (unsigned word = 0; word < kPorts * 16 / 32; word++) dut_->event_loc_i[word] = 0;
    for (unsigned word = 0; word < kPorts * 56 / 32; word++) dut_->event_addr_i[word] = 0;
    for (unsigned port = 0; port < kPorts; port++) {
      const Event& event = in.events[port];
      if (!event.valid) continue;
      dut_->event_valid_i |= 1u << port;
      dut_->event_class_i |= event.cls << (4 * port);
      dut_->event_count_i |= event.count << (4 * port);
      dut_->event_second_class_i |= event.second_cls << (4 * port);
      dut_->event_second_count_i |= event.second_count << (4 * port);
      dut_->event_loc_i[port / 2] |= event.loc << (16 * (port % 2));
      for (unsigned bit = 0; bit < 56; bit++) {
        if ((event.addr >> bit) & 1) {
          const unsigned position = port * 56 + bit;
          dut_->event_addr_i[position / 32] |= 1u << (position % 32);
        }
      }
    }
    dut_->quarantined_i = in.quarantined;
  }

  std::unique_ptr<Vncv_ras_tb> dut_;
  Model model_;
  std::mt19937_64 rng_;
  unsigned event_rate_ = 0;
  uint32_t quarantined_level_ = 0;
  uint32_t last_rdata_ = 0;
  bool last_slverr_ = false;
  unsigned long cycles_ = 0;
  unsigned long checks_ = 0;
  unsigned long errors_ = 0;
};

Inputs one_event(unsigned port, unsigned cls, unsigned count, uint32_t loc, uint64_t addr) {
  Inputs in;
  in.events[port] = Event{true, cls, count, loc, addr};
  return in;
}

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
void test_reset_values(Bench& bench) {
  bench.reset();
  // An access whose setup phase is the first cycle after reset
  bench.expect_eq(bench.read(kRegId), kIdValue, "ID in the first cycle after reset");
  bench.expect_eq(bench.read(kRegIrqEnable), 0, "IRQ_ENABLE reset");
  bench.expect_eq(bench.read(kRegIrqStatus), 0, "IRQ_STATUS reset");
  bench.expect_eq(bench.read(kRegWdogLimit), kWdogReset, "WDOG_LIMIT reset");
  bench.expect_eq(bench.read(kRegLogStatus), 0, "LOG_STATUS reset");
  for (unsigned cls = 0; cls < kClasses; cls++) bench.expect_eq(bench.read(kRegCountBase + 4 * cls), 0, "COUNT reset");
  bench.expect(bench.dut().irq_o == 0, "irq after reset");
}

void test_read_write(Bench& bench) {
  bench.reset();
  bench.write(kRegIrqEnable, 0xffffffff);
  bench.expect_eq(bench.read(kRegIrqEnable), kClassMask, "IRQ_ENABLE holds only class bits");
  bench.write(kRegIrqEnable, 0x00000000, 0x1);
  bench.expect_eq(bench.read(kRegIrqEnable), kClassMask & ~0xffu, "IRQ_ENABLE byte strobe");
  bench.write(kRegWdogLimit, 0x12345678);
  bench.expect_eq(bench.read(kRegWdogLimit), 0x5678, "WDOG_LIMIT width");
  bench.expect_eq(bench.dut().wdog_limit_o, 0x5678, "watchdog limit output");
  bench.write(kRegWdogLimit, 0x0000ab00, 0x2);
  bench.expect_eq(bench.read(kRegWdogLimit), 0xab78, "WDOG_LIMIT byte strobe");
  bench.write(kRegCountBase + 4 * 3, 0x1234);
  bench.expect_eq(bench.read(kRegCountBase + 4 * 3), 0x1234, "COUNT write");
  bench.write(kRegId, 0);
  bench.expect_eq(bench.read(kRegId), kIdValue, "ID is read-only");
  bench.write(kRegLogLoc, 0xffff);
  bench.expect_eq(bench.read(kRegLogLoc), 0, "LOG_LOC is read-only");
  Inputs in;
  in.quarantined = 17;
  bench.cycle(in);
  bench.cycle(in);
  bench.set_quarantined(17);
  bench.expect_eq(bench.read(kRegQuarantined), 17, "QUARANTINED gauge");
  bench.set_quarantined(0);
}

void test_slverr(Bench& bench) {
  bench.reset();
  const uint32_t unmapped[] = {0x014, 0x018, 0x01c, 0x030, 0x03c, 0x06c, 0x070, 0x100, 0xffc, 0x001, 0x006, 0x043};
  for (uint32_t addr : unmapped) {
    bool slverr = false;
    bench.expect_eq(bench.read(addr, &slverr), 0, "unmapped read data");
    bench.expect(slverr, "no PSLVERR on unmapped read");
    bench.expect(bench.write(addr, 0xffffffff), "no PSLVERR on unmapped write");
  }
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    bool slverr = false;
    bench.read(addr, &slverr);
    bench.expect(slverr == !mapped(addr), "PSLVERR decode");
  }
  bench.expect_eq(bench.read(kRegWdogLimit), kWdogReset, "unmapped write changed a register");
}

void test_counters_and_status(Bench& bench) {
  bench.reset();
  bench.write(kRegIrqEnable, 1u << 1);

  // Corrected errors count and set status without an interrupt
  bench.cycle(one_event(0, 0, 1, 0x2e, 0));
  bench.cycle(one_event(2, 0, 2, 0x11, 0));
  bench.idle(2);
  bench.expect_eq(bench.read(kRegCountBase + 0), 3, "class 0 count");
  bench.expect_eq(bench.read(kRegIrqStatus), 1, "class 0 status");
  bench.expect(bench.dut().irq_o == 0, "irq from a disabled class");

  // An uncorrected error raises the interrupt two cycles after the event
  bench.cycle(one_event(5, 1, 1, 0x07, 0));
  bench.expect(bench.dut().irq_o == 0, "irq one cycle after the event");
  bench.cycle(Inputs{});
  bench.expect(bench.dut().irq_o == 1, "irq two cycles after the event");
  bench.expect_eq(bench.read(kRegIrqStatus), 3, "class 1 status");

  // Write one to clear
  bench.write(kRegIrqStatus, 2);
  bench.expect_eq(bench.read(kRegIrqStatus), 1, "W1C of class 1");
  bench.expect(bench.dut().irq_o == 0, "irq after W1C");
  bench.write(kRegIrqStatus, 0);
  bench.expect_eq(bench.read(kRegIrqStatus), 1, "writing zero to status");

  // An event that meets the clear keeps the bit set
  bench.cycle(one_event(1, 5, 1, 0, 0));
  bench.idle(2);
  bench.expect_eq(bench.read(kRegIrqStatus), (1u << 0) | (1u << 5), "class 5 status");
  Inputs meet = one_event(3, 5, 1, 0, 0);
  meet.apb = Apb{true, false, true, kRegIrqStatus, 1u << 5, 0xf};
  bench.cycle(meet);  // the event reaches the status in the access cycle
  meet.events = {};
  meet.apb.penable = true;
  bench.cycle(meet);
  bench.idle(1);
  bench.expect_eq(bench.read(kRegIrqStatus), (1u << 0) | (1u << 5), "status after clear met by an event");
  bench.write(kRegIrqStatus, 1u << 5);
  bench.expect_eq(bench.read(kRegIrqStatus), 1u << 0, "status after clear alone");

  // Saturation, including a write met by events
  bench.write(kRegCountBase + 4 * 6, 0xfffd);
  for (int index = 0; index < 3; index++) bench.cycle(one_event(4 + index, 6, 1, 0, 0));
  bench.idle(2);
  bench.expect_eq(bench.read(kRegCountBase + 4 * 6), kCountMax, "count saturates");
  Inputs burst;
  for (unsigned port = 0; port < kPorts; port++) burst.events[port] = Event{true, 6, 7, 0, 0};
  bench.cycle(burst);
  bench.idle(2);
  bench.expect_eq(bench.read(kRegCountBase + 4 * 6), kCountMax, "count stays saturated");
  bench.write(kRegCountBase + 4 * 6, 0);
  bench.expect_eq(bench.read(kRegCountBase + 4 * 6), 0, "count cleared by write");
  bench.write(kRegCountBase + 4 * 7, 0xffc0);
  bench.cycle(burst);
  bench.idle(2);
  bench.expect_eq(bench.read(kRegCountBase + 4 * 6), 56, "eight events of seven in one cycle");
}

void test_log(Bench& bench) {
  bench.reset();
  bench.cycle(one_event(6, 7, 1, 0x0012, 0x00ab'cdef'0123'4567ULL));
  bench.idle(2);
  bench.expect_eq(bench.read(kRegLogStatus), 1u | (7u << 8), "log captures class");
  bench.expect_eq(bench.read(kRegLogLoc), 0x12, "log location");
  bench.expect_eq(bench.read(kRegLogAddrLo), 0x01234567, "log address low");
  bench.expect_eq(bench.read(kRegLogAddrHi), 0x00abcdef, "log address high");

  bench.cycle(one_event(0, 1, 1, 0x0033, 0));
  bench.idle(2);
  bench.expect_eq(bench.read(kRegLogStatus), 3u | (7u << 8), "second error sets overflow only");
  bench.expect_eq(bench.read(kRegLogLoc), 0x12, "log keeps the first error");

  bench.write(kRegLogStatus, 1);
  bench.expect_eq(bench.read(kRegLogStatus) & 3u, 0, "log cleared");

  Inputs together = one_event(5, 9, 1, 0x0005, 0x1000);
  together.events[2] = Event{true, 0, 1, 0x002e, 0};
  bench.cycle(together);
  bench.idle(2);
  bench.expect_eq(bench.read(kRegLogStatus), 3u | (0u << 8), "lowest port wins and overflow set");
  bench.expect_eq(bench.read(kRegLogLoc), 0x2e, "lowest port location");

  bench.write(kRegLogStatus, 1);
  bench.cycle(one_event(1, 1, 2, 0x0040, 0));
  bench.idle(2);
  bench.expect_eq(bench.read(kRegLogStatus), 3u | (1u << 8), "multi-error event sets overflow");
}

// Errors that meet in one cycle, with the values the register table gives:
// every error counts in its own class, and the log holds the logged class of
// the lowest port with OVERFLOW set for the rest
Event two_classes(unsigned cls, unsigned count, unsigned second_cls, unsigned second_count, uint32_t loc,
                  uint64_t addr) {
  Event event{true, cls, count, loc, addr};
  event.second_cls = second_cls;
  event.second_count = second_count;
  return event;
}

void test_collisions(Bench& bench) {
  bench.reset();

  // Read bus port: a time-out and a late response in one cycle
  Inputs bus;
  bus.events[6] = two_classes(6, 1, 9, 1, 0x0021, 0);
  bench.cycle(bus);
  bench.idle(2);
  bench.expect_eq(bench.read(kRegCountBase + 4 * 6), 1, "RD_TIMEOUT beside a late response");
  bench.expect_eq(bench.read(kRegCountBase + 4 * 9), 1, "LATE_RSP beside a time-out");
  bench.expect_eq(bench.read(kRegIrqStatus), (1u << 6) | (1u << 9), "both classes set status");
  bench.expect_eq(bench.read(kRegLogStatus), 3u | (6u << 8), "time-out logged, overflow for the response");
  bench.expect_eq(bench.read(kRegLogLoc), 0x21, "time-out location");
  bench.write(kRegIrqStatus, kClassMask);
  bench.write(kRegLogStatus, 1);

  // VRF bank 1 (physical register 10, beat 1): uncorrectable lanes 1 and 3,
  // corrected lanes 0 and 2. Only VRF_CE is enabled, so the corrected lanes
  // alone raise the interrupt.
  bench.write(kRegIrqEnable, 1u << 0);
  Inputs beat;
  beat.events[1] = two_classes(1, 2, 0, 2, (10u << 3) | (1u << 2) | 1u, 0);
  bench.cycle(beat);
  bench.cycle(Inputs{});
  bench.expect(bench.dut().irq_o == 1, "corrected lanes beside uncorrectable ones raise the VRF_CE interrupt");
  bench.idle(1);
  bench.expect_eq(bench.read(kRegCountBase + 4 * 0), 2, "VRF_CE lanes of a mixed beat");
  bench.expect_eq(bench.read(kRegCountBase + 4 * 1), 2, "VRF_UE lanes of a mixed beat");
  bench.expect_eq(bench.read(kRegIrqStatus), 3, "VRF_CE and VRF_UE status of a mixed beat");
  bench.expect_eq(bench.read(kRegLogStatus), 3u | (1u << 8), "VRF_UE logged for a mixed beat");
  bench.expect_eq(bench.read(kRegLogLoc), 0x55, "lowest uncorrectable lane logged");
  bench.write(kRegIrqStatus, kClassMask);
  bench.write(kRegLogStatus, 1);
  bench.write(kRegIrqEnable, 0);

  // Eight uncorrectable and eight corrected load buffer words in one event,
  // and a store buffer event on the next port in the same cycle
  Inputs buffers;
  buffers.events[4] = two_classes(3, 8, 2, 8, (0x2du << 2) | 2u, 0);
  buffers.events[5] = two_classes(5, 1, 4, 7, (0x07u << 2) | 0u, 0);
  bench.cycle(buffers);
  bench.idle(2);
  bench.expect_eq(bench.read(kRegCountBase + 4 * 2), 8, "eight LDB_CE in one event");
  bench.expect_eq(bench.read(kRegCountBase + 4 * 3), 8, "eight LDB_UE in one event");
  bench.expect_eq(bench.read(kRegCountBase + 4 * 4), 7, "STB_CE beside STB_UE");
  bench.expect_eq(bench.read(kRegCountBase + 4 * 5), 1, "STB_UE beside STB_CE");
  bench.expect_eq(bench.read(kRegLogStatus), 3u | (3u << 8), "load buffer port logged ahead of the store buffer");
  bench.expect_eq(bench.read(kRegLogLoc), 0xb6, "load buffer row and lane");
  bench.write(kRegLogStatus, 1);

  // Four VRF banks in one cycle, three uncorrectable and one corrected lane
  // each: sixteen errors, twelve of one class
  Inputs banks;
  for (unsigned port = 0; port < 4; port++) banks.events[port] = two_classes(1, 3, 0, 1, 0x100 + port, 0);
  bench.cycle(banks);
  bench.idle(2);
  bench.expect_eq(bench.read(kRegCountBase + 4 * 0), 2 + 4, "VRF_CE from four banks in one cycle");
  bench.expect_eq(bench.read(kRegCountBase + 4 * 1), 2 + 12, "VRF_UE from four banks in one cycle");
  bench.expect_eq(bench.read(kRegLogLoc), 0x100, "bank 0 logged");

  // Every port with fifteen errors in each of two classes: 120 per class
  Inputs full;
  for (unsigned port = 0; port < kPorts; port++)
    full.events[port] = port < 4 ? two_classes(7, 15, 8, 15, 0, 0) : two_classes(8, 15, 7, 15, 0, 0);
  bench.cycle(full);
  bench.idle(2);
  bench.expect_eq(bench.read(kRegCountBase + 4 * 7), 120, "WR_TIMEOUT count of 120 in one cycle");
  bench.expect_eq(bench.read(kRegCountBase + 4 * 8), 120, "WR_ERR count of 120 in one cycle");
  bench.expect_eq(bench.read(kRegLogStatus), 3u | (1u << 8), "log kept while VALID is set");

  // A count write met by a two-class event adds both classes' errors
  bench.write(kRegCountBase + 4 * 10, 0x0100);
  Inputs meet;
  meet.events[7] = two_classes(9, 2, 10, 3, 0x0f, 0x1234);
  meet.apb = Apb{true, false, true, kRegCountBase + 4 * 10, 0xfff0, 0xf};
  bench.cycle(meet);  // the event reaches the counter in the access cycle
  meet.events = {};
  meet.apb.penable = true;
  bench.cycle(meet);
  bench.idle(1);
  bench.expect_eq(bench.read(kRegCountBase + 4 * 10), 0xfff3, "second class added to the written value");
  bench.expect_eq(bench.read(kRegCountBase + 4 * 9), 1 + 2, "logged class of the same event");
  bench.cycle(one_event(7, 10, 15, 0, 0));
  bench.idle(2);
  bench.expect_eq(bench.read(kRegCountBase + 4 * 10), kCountMax, "second class saturates");
}

void test_random(Bench& bench, unsigned transfers) {
  bench.reset();
  bench.set_event_rate(4);
  const uint32_t targets[] = {kRegIrqEnable, kRegIrqStatus, kRegWdogLimit, kRegLogStatus, kRegCountBase,
                              kRegCountBase + 4 * 10, 0x030};
  for (unsigned index = 0; index < transfers; index++) {
    std::mt19937_64& rng = bench.rng();
    const unsigned choice = rng() % 4;
    if (choice == 0) {
      bench.write(targets[rng() % 7], static_cast<uint32_t>(rng()) & (rng() % 2 ? 0xffffffff : 0xfff0),
                  static_cast<uint32_t>(rng() % 16));
    } else if (choice == 1) {
      bench.idle(static_cast<unsigned>(rng() % 5));
    } else {
      bench.read((rng() % 0x50) & ~3u);
    }
  }
  bench.set_event_rate(0);
}

void test_reset_in_traffic(Bench& bench) {
  bench.reset();
  bench.set_event_rate(30);
  bench.write(kRegIrqEnable, kClassMask);
  bench.idle(20);
  bench.write(kRegWdogLimit, 0x55);
  bench.set_event_rate(0);
  bench.expect(bench.dut().irq_o == 1, "irq before reset");
  bench.reset();
  bench.expect(bench.dut().irq_o == 0, "irq cleared by reset");
  bench.expect_eq(bench.dut().wdog_limit_o, kWdogReset, "watchdog limit reset");
  bench.expect_eq(bench.read(kRegIrqStatus), 0, "status cleared by reset");
  bench.expect_eq(bench.read(kRegLogStatus), 0, "log cleared by reset");
  for (unsigned cls = 0; cls < kClasses; cls++)
    bench.expect_eq(bench.read(kRegCountBase + 4 * cls), 0, "count cleared by reset");
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get());

  test_reset_values(bench);
  test_read_write(bench);
  test_slverr(bench);
  test_counters_and_status(bench);
  test_log(bench);
  test_collisions(bench);
  test_random(bench, 20000);
  test_reset_in_traffic(bench);

  std::printf("%lu checks\n", bench.checks());
  if (bench.errors() != 0) {
    std::printf("FAIL: %lu errors\n", bench.errors());
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}

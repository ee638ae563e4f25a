// ============================================================================
// tb_fpu.cpp
// ncv_fpu instruction sequences with backpressure, kills and reset
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_fpu.h"
#include "verilated.h"

namespace {

// fpu_op_e in package order
const char* const kOpNames[] = {
    "Add",        "Sub",       "Rsub",       "Mul",         "Macc",       "Nmacc",
    "Msac",       "Nmsac",     "Madd",       "Nmadd",       "Msub",       "Nmsub",
    "Wadd",       "Wsub",      "Wmul",       "Wmacc",       "Wnmacc",     "Wmsac",
    "Wnmsac",     "Div",       "Rdiv",       "Sqrt",        "Min",        "Max",
    "Sgnj",       "Sgnjn",     "Sgnjx",      "Mfeq",        "Mfne",       "Mflt",
    "Mfle",       "Mfgt",      "Mfge",       "Class",       "Merge",      "Mv",
    "CvtXuF",     "CvtXF",     "CvtFXu",     "CvtFX",       "CvtRtzXuF",  "CvtRtzXF",
    "WcvtXuF",    "WcvtXF",    "WcvtFXu",    "WcvtFX",      "WcvtFF",     "WcvtRtzXuF",
    "WcvtRtzXF",  "NcvtXuF",   "NcvtXF",     "NcvtFXu",     "NcvtFX",     "NcvtFF",
    "NcvtRodFF",  "NcvtRtzXuF", "NcvtRtzXF", "Rec7",        "Rsqrt7"};

#ifndef NCV_FPU_LANES
#define NCV_FPU_LANES 4
#endif

constexpr int kRobIds = 64;
// Passes a reduced unit takes over one beat
constexpr int kPasses = 4 / NCV_FPU_LANES;
constexpr int kWords = 8;  // 32-bit words of a beat

struct Beat256 {
  uint32_t word[kWords] = {};
};

bool parse_beat(const std::string& text, Beat256& beat) {
  if (text.size() != 64) return false;
  for (int k = 0; k < kWords; k++) {
    const std::string part = text.substr(64 - 8 * (k + 1), 8);
    beat.word[k] = uint32_t(std::strtoul(part.c_str(), nullptr, 16));
  }
  return true;
}

std::string beat_text(const Beat256& beat) {
  char buffer[72];
  for (int k = 0; k < kWords; k++) std::snprintf(buffer + 8 * k, 9, "%08x", beat.word[kWords - 1 - k]);
  return std::string(buffer, 64);
}

struct SrcBeat {
  int egrp, first, last;
  Beat256 vs1, vs2, vd;
  unsigned vs1_poison, vs2_poison, vd_poison;
  uint32_t mask;
  int mask_poison;
};

struct WriteBeat {
  int preg, beat;
  Beat256 data;
  unsigned poison;
  int last;
};

struct Status {
  int exc, cause, exc_elem;
  unsigned fflags;
};

struct Insn {
  int line = 0;
  int op = 0;
  int sew = 0, vs2_eew = 0, lmul = 0, vd_emul = 0, vd_mask = 0;
  int vl = 0, vstart = 0, masked = 0, vta = 0, vma = 0, use_scalar = 0;
  uint64_t scalar = 0;
  int frm = 0;
  int vd_preg[8] = {};
  std::vector<SrcBeat> beats;
  std::vector<WriteBeat> writes;
  Status status{};
  // Run state
  int rob_id = -1;
  long killed_at = -1;
};

int op_code(const std::string& name) {
  for (size_t k = 0; k < sizeof(kOpNames) / sizeof(kOpNames[0]); k++) {
    if (name == kOpNames[k]) return int(k);
  }
  return -1;
}

bool load(const std::string& path, std::vector<Insn>& insns) {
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
    std::istringstream fields(text);
    std::string kind;
    fields >> kind;
    bool ok = true;
    if (kind == "insn") {
      Insn insn;
      std::string name;
      fields >> name >> insn.sew >> insn.vs2_eew >> insn.lmul >> insn.vd_emul >> insn.vd_mask >>
          insn.vl >> insn.vstart >> insn.masked >> insn.vta >> insn.vma >> insn.use_scalar >>
          std::hex >> insn.scalar >> std::dec >> insn.frm;
      for (int& preg : insn.vd_preg) fields >> preg;
      insn.op = op_code(name);
      insn.line = number;
      ok = !fields.fail() && insn.op >= 0;
      insns.push_back(insn);
    } else if (kind == "beat" && !insns.empty()) {
      SrcBeat beat{};
      std::string vs1, vs2, vd;
      fields >> beat.egrp >> beat.first >> beat.last >> vs1 >> std::hex >> beat.vs1_poison >> vs2 >>
          beat.vs2_poison >> vd >> beat.vd_poison >> beat.mask >> beat.mask_poison;
      ok = !fields.fail() && parse_beat(vs1, beat.vs1) && parse_beat(vs2, beat.vs2) &&
           parse_beat(vd, beat.vd);
      insns.back().beats.push_back(beat);
    } else if (kind == "write" && !insns.empty()) {
      WriteBeat write{};
      std::string data;
      fields >> write.preg >> write.beat >> data >> std::hex >> write.poison >> write.last;
      ok = !fields.fail() && parse_beat(data, write.data);
      insns.back().writes.push_back(write);
    } else if (kind == "status" && !insns.empty()) {
      Status& status = insns.back().status;
      fields >> status.exc >> status.cause >> status.exc_elem >> std::hex >> status.fflags;
      ok = !fields.fail();
    } else {
      ok = false;
    }
    if (!ok) {
      std::fprintf(stderr, "%s:%d: cannot parse '%s'\n", path.c_str(), number, text.c_str());
      return false;
    }
  }
  return true;
}

void set_beat(VlWide<8>& port, const Beat256& beat) {
  for (int k = 0; k < kWords; k++) port[k] = beat.word[k];
}

Beat256 get_beat(const VlWide<8>& port) {
  Beat256 beat;
  for (int k = 0; k < kWords; k++) beat.word[k] = port[k];
  return beat;
}

bool same(const Beat256& a, const Beat256& b) {
  return std::memcmp(a.word, b.word, sizeof(a.word)) == 0;
}

struct Expected {
  size_t insn;
  size_t index;  // write index, or the writes' count for the status
};

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::string> files;
  unsigned seed = 1;
  int ready_percent = 70;
  int kill_permille = 0;
  int reset_at = -1;
  for (int k = 1; k < argc; k++) {
    std::string arg = argv[k];
    if (arg.rfind("+seed=", 0) == 0) {
      seed = std::strtoul(arg.c_str() + 6, nullptr, 0);
    } else if (arg.rfind("+ready=", 0) == 0) {
      ready_percent = std::atoi(arg.c_str() + 7);
    } else if (arg.rfind("+kill=", 0) == 0) {
      kill_permille = std::atoi(arg.c_str() + 6);
    } else if (arg.rfind("+reset_at=", 0) == 0) {
      reset_at = std::atoi(arg.c_str() + 10);
    } else if (arg[0] != '+') {
      files.push_back(arg);
    }
  }

  std::vector<Insn> insns;
  for (const auto& file : files) {
    if (!load(file, insns)) return 2;
  }
  if (insns.empty()) {
    std::fprintf(stderr, "no instructions given\n");
    return 2;
  }

  auto* context = new VerilatedContext;
  context->commandArgs(argc, argv);
  auto* dut = new Vtb_fpu{context};
  std::mt19937 rng(seed);

  std::deque<Expected> writes;
  std::deque<size_t> statuses;
  size_t failed = 0;
  size_t checked = 0;
  long cycle = 0;
  int next_rob = 0;
  size_t send_insn = 0;
  size_t send_beat = 0;
  bool holding = false;
  std::vector<size_t> started;  // instructions with beats sent, status not yet seen

  auto fail = [&](const char* what, const Insn& insn) {
    if (failed < 20) std::fprintf(stderr, "cycle %ld, insn at line %d: %s\n", cycle, insn.line, what);
    failed++;
  };

  auto drive_beat = [&](const Insn& insn, const SrcBeat& beat) {
    dut->rob_id_i = insn.rob_id;
    dut->op_i = insn.op;
    dut->sew_i = insn.sew;
    dut->vs2_eew_i = insn.vs2_eew;
    dut->lmul_i = insn.lmul;
    dut->vd_emul_i = insn.vd_emul;
    dut->vd_mask_i = insn.vd_mask;
    dut->vl_i = insn.vl;
    dut->vstart_i = insn.vstart;
    dut->masked_i = insn.masked;
    dut->vta_i = insn.vta;
    dut->vma_i = insn.vma;
    dut->use_scalar_i = insn.use_scalar;
    dut->scalar_i = insn.scalar;
    dut->frm_i = insn.frm;
    uint64_t pregs = 0;
    for (int k = 0; k < 8; k++) pregs |= uint64_t(insn.vd_preg[k]) << (6 * k);
    dut->vd_preg_i = pregs;
    dut->egrp_i = beat.egrp;
    dut->first_i = beat.first;
    dut->last_i = beat.last;
    set_beat(dut->vs1_i, beat.vs1);
    set_beat(dut->vs2_i, beat.vs2);
    set_beat(dut->vd_i, beat.vd);
    dut->vs1_poison_i = beat.vs1_poison;
    dut->vs2_poison_i = beat.vs2_poison;
    dut->vd_poison_i = beat.vd_poison;
    dut->mask_i = beat.mask;
    dut->mask_poison_i = beat.mask_poison;
  };

  // Kill the instruction at position pick of started[] and every younger one.
  // Later instructions reuse the killed ROB ids, as the ROB hands them out again.
  auto kill_from = [&](size_t pick, bool all) {
    const Insn& oldest = insns[started[pick]];
    dut->flush_valid_i = 1;
    dut->flush_all_i = all;
    dut->flush_rob_id_i = oldest.rob_id;
    next_rob = all ? next_rob : oldest.rob_id;
    for (size_t k = pick; k < started.size(); k++) insns[started[k]].killed_at = cycle;
    started.resize(pick);
    // Kill-all also takes instructions that have reported but still have
    // writes queued, because they are not committed yet.
    if (all) {
      for (const Expected& write : writes) {
        if (insns[write.insn].killed_at < 0) insns[write.insn].killed_at = cycle;
      }
    }
    if (send_beat != 0 || holding) {
      send_insn++;
      send_beat = 0;
    }
    holding = false;
  };

  auto begin_insn = [&]() {
    Insn& insn = insns[send_insn];
    insn.rob_id = next_rob;
    next_rob = (next_rob + 1) % kRobIds;
    started.push_back(send_insn);
    for (size_t k = 0; k < insn.writes.size(); k++) writes.push_back({send_insn, k});
    statuses.push_back(send_insn);
  };

  // Reset with random inputs
  dut->rst_ni = 0;
  dut->beat_valid_i = 0;
  dut->wr_ready_i = 0;
  dut->flush_valid_i = 0;
  for (int k = 0; k < 4; k++) {
    dut->clk_i = 0;
    dut->eval();
    dut->clk_i = 1;
    dut->eval();
  }
  dut->rst_ni = 1;

  const long cycle_limit = 200000;

  // A beat refused this long means the unit has hung. Random kills would
  // otherwise discard the refused instruction and hide the hang. The limit
  // covers an FP64 divide beat behind a full result queue at 30% ready, and
  // a reduced unit divides the beat in kPasses passes one after another.
  const long stall_limit = 400 * kPasses;
  long stalled = 0;
  while (send_insn < insns.size() || !started.empty()) {
    if (++cycle > cycle_limit) {
      std::fprintf(stderr, "watchdog: stuck at cycle %ld with %zu instructions open\n", cycle,
                   started.size());
      failed++;
      break;
    }

    // Drive inputs for this cycle
    dut->flush_valid_i = 0;
    dut->flush_all_i = 0;
    dut->wr_ready_i = int(rng() % 100) < ready_percent;

    bool in_reset = false;
    if (cycle == reset_at || cycle == reset_at + 1) {
      in_reset = true;
      dut->rst_ni = 0;
      if (cycle == reset_at) {
        for (size_t index : started) insns[index].killed_at = cycle;
        for (const Expected& write : writes) {
          if (insns[write.insn].killed_at < 0) insns[write.insn].killed_at = cycle;
        }
        started.clear();
        if (send_beat != 0 || holding) {
          send_insn++;
          send_beat = 0;
        }
        holding = false;
      }
    } else {
      dut->rst_ni = 1;
    }

    // The sequencer needs cycles to bring a new instruction after a kill, so
    // nothing is sent in the kill cycle itself.
    bool kill = false;
    if (!in_reset && kill_permille > 0 && !started.empty() && int(rng() % 1000) < kill_permille) {
      const bool all = rng() % 4 == 0;
      kill_from(all ? 0 : rng() % started.size(), all);
      kill = true;
    }

    bool send = false;
    if (!in_reset && !kill && send_insn < insns.size() && (holding || rng() % 6 != 0)) {
      if (send_beat == 0 && !holding) begin_insn();
      send = true;
      drive_beat(insns[send_insn], insns[send_insn].beats[send_beat]);
    }
    dut->beat_valid_i = send;
    dut->clk_i = 0;
    dut->eval();

    if (in_reset && (dut->beat_ready_o || dut->wr_valid_o || dut->status_valid_o)) {
      std::fprintf(stderr, "cycle %ld: ready or valid high in reset\n", cycle);
      failed++;
    }

    // Sample the outputs before the edge
    if (dut->wr_valid_o && dut->wr_ready_i) {
      while (!writes.empty() && insns[writes.front().insn].killed_at >= 0) writes.pop_front();
      if (writes.empty()) {
        std::fprintf(stderr, "cycle %ld: unexpected write, rob %d\n", cycle, int(dut->wr_rob_id_o));
        failed++;
      } else {
        const Expected expected = writes.front();
        writes.pop_front();
        const Insn& insn = insns[expected.insn];
        const WriteBeat& write = insn.writes[expected.index];
        const Beat256 data = get_beat(dut->wr_data_o);
        if (int(dut->wr_rob_id_o) != insn.rob_id || int(dut->wr_preg_o) != write.preg ||
            int(dut->wr_beat_o) != write.beat || !same(data, write.data) ||
            unsigned(dut->wr_poison_o) != write.poison || int(dut->wr_last_o) != write.last) {
          if (failed < 20) {
            std::fprintf(stderr,
                         "  write %zu: expected rob %d p%d.%d poison %x last %d %s\n"
                         "  got               rob %d p%d.%d poison %x last %d %s\n",
                         expected.index, insn.rob_id, write.preg, write.beat, write.poison,
                         write.last, beat_text(write.data).c_str(), int(dut->wr_rob_id_o),
                         int(dut->wr_preg_o), int(dut->wr_beat_o), unsigned(dut->wr_poison_o),
                         int(dut->wr_last_o), beat_text(data).c_str());
          }
          fail("write mismatch", insn);
        }
        checked++;
      }
    }

    if (dut->status_valid_o) {
      while (!statuses.empty() && insns[statuses.front()].killed_at >= 0) statuses.pop_front();
      if (statuses.empty()) {
        std::fprintf(stderr, "cycle %ld: unexpected status, rob %d\n", cycle,
                     int(dut->status_rob_id_o));
        failed++;
      } else {
        const size_t index = statuses.front();
        statuses.pop_front();
        const Insn& insn = insns[index];
        const Status& status = insn.status;
        if (int(dut->status_rob_id_o) != insn.rob_id || int(dut->status_exc_o) != status.exc ||
            int(dut->status_cause_o) != status.cause ||
            int(dut->status_exc_elem_o) != status.exc_elem ||
            unsigned(dut->status_fflags_o) != status.fflags) {
          if (failed < 20) {
            std::fprintf(stderr,
                         "  status: expected rob %d exc %d cause %d elem %d flags %02x, got rob %d "
                         "exc %d cause %d elem %d flags %02x\n",
                         insn.rob_id, status.exc, status.cause, status.exc_elem, status.fflags,
                         int(dut->status_rob_id_o), int(dut->status_exc_o),
                         int(dut->status_cause_o), int(dut->status_exc_elem_o),
                         unsigned(dut->status_fflags_o));
          }
          fail("status mismatch", insn);
        }
        checked++;
        for (size_t k = 0; k < started.size(); k++) {
          if (started[k] == index) {
            started.erase(started.begin() + long(k));
            break;
          }
        }
      }
    }

    // Beat handshake
    if (send) {
      if (dut->beat_ready_o) {
        holding = false;
        stalled = 0;
        if (++send_beat == insns[send_insn].beats.size()) {
          send_insn++;
          send_beat = 0;
        }
      } else {
        holding = true;
        if (++stalled == stall_limit) {
          std::fprintf(stderr, "cycle %ld: beat refused for %ld cycles\n", cycle, stall_limit);
          failed++;
        }
      }
    } else if (!holding) {
      stalled = 0;
    }

    dut->clk_i = 1;
    dut->eval();
  }

  // An instruction whose status came but whose writes are still queued
  for (int drain = 0; drain < 100 && !writes.empty(); drain++) {
    dut->clk_i = 0;
    dut->wr_ready_i = 1;
    dut->beat_valid_i = 0;
    dut->flush_valid_i = 0;
    dut->eval();
    if (dut->wr_valid_o) {
      const Expected expected = writes.front();
      writes.pop_front();
      const Insn& insn = insns[expected.insn];
      if (insn.killed_at < 0) {
        const WriteBeat& write = insn.writes[expected.index];
        if (int(dut->wr_rob_id_o) != insn.rob_id || !same(get_beat(dut->wr_data_o), write.data)) {
          fail("write mismatch in drain", insn);
        }
        checked++;
      }
    }
    dut->clk_i = 1;
    dut->eval();
  }
  while (!writes.empty() && insns[writes.front().insn].killed_at >= 0) writes.pop_front();
  if (!writes.empty()) {
    std::fprintf(stderr, "%zu writes never came\n", writes.size());
    failed++;
  }

  size_t killed = 0;
  for (const auto& insn : insns) killed += insn.killed_at >= 0;
  dut->final();
  std::printf("fpu: %zu instructions, %zu killed, %zu writes and statuses checked, %ld cycles\n",
              insns.size(), killed, checked, cycle);
  std::printf("%zu passed, %zu failed\n", failed ? 0 : checked, failed);
  delete dut;
  delete context;
  return failed == 0 ? 0 : 1;
}

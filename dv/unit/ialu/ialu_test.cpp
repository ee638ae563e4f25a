// ============================================================================
// ialu_test.cpp
// Random instruction test of the integer unit at its beat ports
// ============================================================================

#include <deque>
#include <map>
#include <memory>
#include <vector>

#include "Vialu_tb.h"
#include "ialu_model.h"
#include "verilated.h"

// ----------------------------------------------------------------------------
// Port access
// ----------------------------------------------------------------------------

template <typename T>
static void set_bits(T &signal, unsigned offset, unsigned width, uint64_t value) {
  T mask = static_cast<T>(width_mask(width)) << offset;
  signal = static_cast<T>((signal & ~mask) | ((static_cast<T>(value) << offset) & mask));
}

template <std::size_t N>
static void set_bits(VlWide<N> &signal, unsigned offset, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = offset + i;
    uint32_t &word = signal[bit / 32];
    uint32_t b = static_cast<uint32_t>((value >> i) & 1);
    word = (word & ~(1u << (bit % 32))) | (b << (bit % 32));
  }
}

template <typename T>
static uint64_t get_bits(const T &signal, unsigned offset, unsigned width) {
  return static_cast<uint64_t>(signal >> offset) & width_mask(width);
}

template <std::size_t N>
static uint64_t get_bits(const VlWide<N> &signal, unsigned offset, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = offset + i;
    value |= static_cast<uint64_t>((signal[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

// ----------------------------------------------------------------------------
// Instructions
// ----------------------------------------------------------------------------

static constexpr unsigned kRegBytes = 64;
static constexpr unsigned kSlotRegs = 8;

struct Insn {
  unsigned port = 0, op = 0, sew_log = 0, ext_factor = 0, whole_regs = 0;
  int lmul_log = 0;
  Shape shape = ShapeNormal;
  unsigned vl = 0, vstart = 0, vxrm = 0;
  bool vta = false, vma = false, masked = false, use_scalar = false;
  uint64_t scalar = 0;
  unsigned vs1_reg = 0, vs2_reg = 0;
  unsigned vs1_log = 0, vs2_log = 0, vd_log = 0, widest_log = 0;
  unsigned egrps = 0, dest_regs = 0, slot = 0, rob_id = 0;
  std::vector<uint8_t> old, expect, got;
  std::vector<uint8_t> old_poison, expect_poison, got_poison;  // per destination beat, 4 lanes
  std::vector<int> written;
  bool expect_vxsat = false, status_seen = false, status_vxsat = false, status_exc = false;
  bool killed = false;
};

struct Env {
  Rng rng{0x4d4u};
  uint8_t src[32][kRegBytes];
  uint8_t src_poison[32][2];  // per source register beat, 4 lanes
  bool poison_test = false;
  bool word_poisoned(unsigned base, unsigned log, unsigned i) const {
    unsigned off = i << log;
    unsigned reg = (base + off / kRegBytes) % 32;
    unsigned beat = (off % kRegBytes) / 32;
    unsigned lane = (off % 32) / 8;
    return (src_poison[reg][beat] >> lane) & 1;
  }
  bool v0_bit(unsigned i) const { return i < 512 && ((src[0][i / 8] >> (i % 8)) & 1); }
  uint64_t src_elem(unsigned base, unsigned log, unsigned i) const {
    unsigned bytes = 1u << log;
    uint64_t v = 0;
    for (unsigned b = 0; b < bytes; b++) {
      unsigned off = i * bytes + b;
      v |= static_cast<uint64_t>(src[base + off / kRegBytes][off % kRegBytes]) << (8 * b);
    }
    return v;
  }
};

static uint64_t buf_elem(const std::vector<uint8_t> &buf, unsigned log, unsigned i) {
  unsigned bytes = 1u << log;
  uint64_t v = 0;
  for (unsigned b = 0; b < bytes; b++) v |= static_cast<uint64_t>(buf[i * bytes + b]) << (8 * b);
  return v;
}

static void buf_put(std::vector<uint8_t> &buf, unsigned log, unsigned i, uint64_t v) {
  unsigned bytes = 1u << log;
  for (unsigned b = 0; b < bytes; b++) buf[i * bytes + b] = static_cast<uint8_t>(v >> (8 * b));
}

static unsigned group_regs(int emul_log) { return emul_log <= 0 ? 1 : 1u << emul_log; }

// Legal shape, SEW and LMUL for a random operation
static Insn random_insn(Env &env, unsigned port) {
  Rng &rng = env.rng;
  Insn in;
  in.port = port;
  for (;;) {
    in.op = port == 0 ? rng.below(AluOpCount) : rng.below(MulOpCount);
    bool wide_vs2 = rng.below(2);
    in.shape = port == 0 ? alu_shape(in.op, wide_vs2) : mul_shape(in.op);
    in.sew_log = rng.below(4);
    in.vs1_log = in.vs2_log = in.vd_log = in.sew_log;
    if (in.shape == ShapeWiden || in.shape == ShapeWidenWide) {
      if (in.sew_log == 3) continue;
      in.vd_log = in.sew_log + 1;
      if (in.shape == ShapeWidenWide) in.vs2_log = in.sew_log + 1;
    }
    if (in.shape == ShapeNarrow) {
      if (in.sew_log == 3) continue;
      in.vs2_log = in.sew_log + 1;
    }
    if (in.shape == ShapeExt) {
      if (in.sew_log == 0) continue;
      in.ext_factor = 1 + rng.below(in.sew_log);
      in.vs2_log = in.sew_log - in.ext_factor;
    }
    in.widest_log = std::max(in.vs2_log, in.shape == ShapeMaskDest ? in.sew_log : in.vd_log);
    in.widest_log = std::max(in.widest_log, in.vs1_log);
    in.lmul_log = static_cast<int>(rng.below(7)) - 3;
    if (in.lmul_log < static_cast<int>(in.sew_log) - 3) continue;
    bool fits = true;
    for (unsigned log : {in.vs1_log, in.vs2_log, in.vd_log}) {
      int emul = in.lmul_log + static_cast<int>(log) - static_cast<int>(in.sew_log);
      if (emul > 3 || emul < -3 || static_cast<int>(log) - emul > 3) fits = false;
    }
    if (!fits) continue;
    // A fractional narrowing destination leaves its upper beat unwritten
    if (in.shape == ShapeNarrow && in.lmul_log < 0) continue;
    break;
  }

  unsigned sew_bits = 8u << in.sew_log;
  unsigned vlmax = in.lmul_log >= 0 ? (512 / sew_bits) << in.lmul_log
                                    : (512 / sew_bits) >> (-in.lmul_log);
  int widest_emul = in.lmul_log + static_cast<int>(in.widest_log) - static_cast<int>(in.sew_log);
  in.egrps = 2 * group_regs(widest_emul);
  in.dest_regs = in.shape == ShapeMaskDest
                     ? 1
                     : group_regs(in.lmul_log + static_cast<int>(in.vd_log) -
                                  static_cast<int>(in.sew_log));
  if (in.shape == ShapeWhole) {
    in.whole_regs = 1u << rng.below(4);
    in.egrps = 2 * in.whole_regs;
    in.dest_regs = in.whole_regs;
    vlmax = in.whole_regs * 512 / sew_bits;
  }

  in.vl = rng.below(4) ? 1 + rng.below(vlmax) : vlmax;
  in.vstart = rng.below(4) == 0 ? rng.below(in.vl) : 0;
  in.vta = rng.below(2);
  in.vma = rng.below(2);
  in.vxrm = rng.below(4);
  in.masked = in.shape != ShapeWhole && in.op != AluMv && rng.below(2);
  if (port == 0 && (in.op == AluAdc || in.op == AluSbc || in.op == AluMerge)) in.masked = true;
  in.use_scalar = in.shape != ShapeExt && in.shape != ShapeWhole && rng.below(3) == 0;
  in.scalar = operand(rng);
  in.vs1_reg = 8 * (1 + rng.below(3));
  in.vs2_reg = 8 * (1 + rng.below(3));
  return in;
}

// ----------------------------------------------------------------------------
// Expected destination
// ----------------------------------------------------------------------------

static void compute_expect(const Env &env, Insn &in) {
  in.expect = in.old;
  in.expect_vxsat = false;
  unsigned w = 8u << in.sew_log;
  uint64_t wm = width_mask(w);
  bool mask_data = in.port == 0 && alu_mask_is_data(in.op);
  bool whole = in.shape == ShapeWhole;

  if (in.shape == ShapeMaskDest) {
    for (unsigned i = 0; i < 512; i++) {
      unsigned bit;
      unsigned old = (in.old[i / 8] >> (i % 8)) & 1;
      if (i < in.vstart) bit = old;
      else if (i >= in.vl) bit = 1;
      else if (in.masked && !mask_data && !env.v0_bit(i)) bit = in.vma ? 1 : old;
      else {
        uint64_t a = env.src_elem(in.vs2_reg, in.sew_log, i);
        uint64_t b = in.use_scalar ? in.scalar & wm : env.src_elem(in.vs1_reg, in.sew_log, i);
        bool sat;
        bit = static_cast<unsigned>(
            alu_element(in.op, w, a, b, env.v0_bit(i), in.masked, in.vxrm, 0, sat) & 1);
      }
      in.expect[i / 8] = static_cast<uint8_t>((in.expect[i / 8] & ~(1u << (i % 8))) | (bit << (i % 8)));
    }
    return;
  }

  unsigned elements = in.dest_regs * kRegBytes >> in.vd_log;
  for (unsigned i = 0; i < elements; i++) {
    uint64_t old = buf_elem(in.old, in.vd_log, i);
    uint64_t ones = width_mask(8u << in.vd_log);
    uint64_t value;
    if (i < in.vstart) value = old;
    else if (!whole && i >= in.vl) value = in.vta ? ones : old;
    else if (in.masked && !mask_data && !env.v0_bit(i)) value = in.vma ? ones : old;
    else {
      uint64_t a = env.src_elem(in.vs2_reg, in.vs2_log, i);
      uint64_t b = in.use_scalar ? in.scalar & wm : env.src_elem(in.vs1_reg, in.vs1_log, i);
      bool sat = false;
      if (in.port == 1) {
        value = mul_element(in.op, w, a, b, old, in.vxrm, sat);
      } else if (in.shape == ShapeWiden || in.shape == ShapeWidenWide) {
        bool sgn = in.op == AluWadd || in.op == AluWsub;
        uint64_t ea = in.shape == ShapeWidenWide ? a
                      : sgn ? static_cast<uint64_t>(sext(a, w)) : a;
        uint64_t eb = sgn ? static_cast<uint64_t>(sext(b, w)) : b;
        value = alu_element(in.op, 2 * w, ea, eb, 0, false, in.vxrm, 0, sat);
      } else {
        value = alu_element(in.op, w, a, b, env.v0_bit(i), in.masked, in.vxrm, in.ext_factor, sat);
      }
      in.expect_vxsat |= sat;
    }
    buf_put(in.expect, in.vd_log, i, value);
  }
}

// ----------------------------------------------------------------------------
// Expected poison
// ----------------------------------------------------------------------------

// A destination lane word is poisoned when a written element read a poisoned
// source word, when it keeps an element from a poisoned old word, or when
// its element group was predicated by a poisoned mask word.
static bool mul_reads_vd(unsigned op) {
  return (op >= MulMacc && op <= MulNmsub) || (op >= MulWmaccu && op <= MulWmaccus);
}

static void compute_expect_poison(const Env &env, Insn &in) {
  unsigned beats = in.dest_regs * 2;
  in.expect_poison.assign(beats, 0);
  bool mask_data = in.port == 0 && alu_mask_is_data(in.op);
  bool whole = in.shape == ShapeWhole;
  bool mask_dest = in.shape == ShapeMaskDest;
  unsigned dest_log = in.vd_log;
  unsigned elements = mask_dest ? 512 : in.dest_regs * kRegBytes >> dest_log;
  auto dest_word = [&](unsigned i) {
    unsigned off = mask_dest ? i / 8 : i << dest_log;
    return std::make_pair(off / 32, (off % 32) / 8);
  };
  auto mark = [&](unsigned i) {
    auto w = dest_word(i);
    in.expect_poison[w.first] |= 1u << w.second;
  };
  auto old_poisoned = [&](unsigned i) {
    auto w = dest_word(i);
    return (in.old_poison[w.first] >> w.second) & 1;
  };
  for (unsigned i = 0; i < elements; i++) {
    bool covered = i < (in.egrps * (32u >> in.widest_log));
    if (!covered) continue;
    bool tail = !whole && i >= in.vl;
    bool prestart = i < in.vstart;
    bool inactive = in.masked && !mask_data && !env.v0_bit(i);
    bool ones = (tail && (mask_dest || in.vta)) || (!prestart && !tail && inactive && in.vma);
    bool fresh = !prestart && !tail && !inactive;
    if (fresh) {
      bool p = env.word_poisoned(in.vs2_reg, in.vs2_log, i);
      if (!in.use_scalar) p |= env.word_poisoned(in.vs1_reg, in.vs1_log, i);
      if (in.port == 1 && mul_reads_vd(in.op)) p |= old_poisoned(i);
      if (p) mark(i);
    } else if (!ones && old_poisoned(i)) {
      mark(i);
    }
  }
  // Poisoned mask words
  if (in.masked) {
    unsigned group = 32u >> in.widest_log;
    for (unsigned g = 0; g < in.egrps; g++) {
      unsigned bit = g * group;
      bool p = (env.src_poison[0][bit / 256] >> ((bit % 256) / 64)) & 1;
      if (!p) continue;
      for (unsigned j = 0; j < group; j++) mark(bit + j);
      if (!mask_dest) {
        // every lane word of the destination beat or half written here
        auto first = dest_word(bit);
        auto last = dest_word(bit + group - 1);
        for (unsigned lane = first.second; lane <= last.second; lane++) {
          in.expect_poison[first.first] |= 1u << lane;
        }
      }
    }
  }
}

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------

struct Harness {
  std::unique_ptr<Vialu_tb> dut = std::make_unique<Vialu_tb>();
  Env env;
  Checker check;
  unsigned long cycle = 0;
  unsigned next_rob = 0;
  std::map<unsigned, Insn *> by_rob;
  std::deque<Insn> pending[2];
  Insn *active[2] = {nullptr, nullptr};
  unsigned active_egrp[2] = {0, 0};
  bool holding[2] = {false, false};
  bool slot_busy[2][2] = {{false, false}, {false, false}};
  std::deque<Insn> live[2];
  int only_port = -1;
  unsigned long poisoned = 0;
  unsigned long verified = 0, killed = 0, flushes = 0, saturating = 0, divides = 0;
  unsigned long port_beats[2] = {0, 0}, port_writes[2] = {0, 0};

  void tick() {
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
    cycle++;
  }

  unsigned slot_base(unsigned port, unsigned slot) const { return 32 + 16 * port + 8 * slot; }

  // The ROB holds 32 entries, so ids in flight stay within half the range
  bool rob_window_full() const {
    for (unsigned p = 0; p < 2; p++) {
      for (const Insn &in : live[p]) {
        if (((next_rob - in.rob_id) & 63) >= 31) return true;
      }
    }
    return false;
  }

  bool start(unsigned port) {
    if (pending[port].empty() || rob_window_full()) return false;
    for (unsigned s = 0; s < 2; s++) {
      if (slot_busy[port][s]) continue;
      live[port].push_back(pending[port].front());
      pending[port].pop_front();
      Insn &in = live[port].back();
      in.slot = s;
      in.rob_id = next_rob;
      next_rob = (next_rob + 1) % 64;
      slot_busy[port][s] = true;
      in.old.resize(in.dest_regs * kRegBytes);
      for (auto &b : in.old) b = static_cast<uint8_t>(env.rng.next());
      in.got = in.old;
      in.written.assign(in.dest_regs * 2, 0);
      in.old_poison.assign(in.dest_regs * 2, 0);
      if (env.poison_test && env.rng.below(3) == 0) {
        for (auto &p : in.old_poison) p = env.rng.below(8) == 0 ? 1u << env.rng.below(4) : 0;
      }
      in.got_poison.assign(in.dest_regs * 2, 0);
      compute_expect(env, in);
      compute_expect_poison(env, in);
      by_rob[in.rob_id] = &in;
      active[port] = &in;
      active_egrp[port] = 0;
      return true;
    }
    return false;
  }

  void drive(unsigned port) {
    Vialu_tb &d = *dut;
    Insn *in = active[port];
    // A presented beat stays until it is taken
    bool valid = in && (holding[port] || env.rng.below(8) != 0);
    holding[port] = valid;
    set_bits(d.beat_valid_i, port, 1, valid);
    if (!in) return;
    unsigned g = active_egrp[port];
    unsigned elems = 32u >> in->widest_log;
    unsigned first_elem = g * elems;
    set_bits(d.rob_id_i, 6 * port, 6, in->rob_id);
    set_bits(d.op_i, 7 * port, 7, in->op);
    set_bits(d.sew_i, 2 * port, 2, in->sew_log);
    set_bits(d.vs2_eew_i, 2 * port, 2, in->vs2_log);
    set_bits(d.masked_i, port, 1, in->masked);
    set_bits(d.vta_i, port, 1, in->vta);
    set_bits(d.vma_i, port, 1, in->vma);
    set_bits(d.vl_i, 10 * port, 10, in->vl);
    set_bits(d.vstart_i, 9 * port, 9, in->vstart);
    set_bits(d.use_scalar_i, port, 1, in->use_scalar);
    set_bits(d.scalar_i, 64 * port, 64, in->scalar);
    set_bits(d.vxrm_i, 2 * port, 2, in->vxrm);
    for (unsigned r = 0; r < 8; r++) {
      set_bits(d.vd_preg_i, 48 * port + 6 * r, 6, slot_base(port, in->slot) + r);
    }
    set_bits(d.egrp_i, 4 * port, 4, g);
    set_bits(d.first_i, port, 1, g == 0);
    set_bits(d.last_i, port, 1, g + 1 == in->egrps);

    auto beat_of = [&](unsigned base, unsigned log, unsigned dest) -> std::vector<uint8_t> {
      unsigned offset = (first_elem << log) / 32 * 32;
      std::vector<uint8_t> beat(32);
      for (unsigned b = 0; b < 32; b++) {
        unsigned off = offset + b;
        if (dest) beat[b] = off < in->old.size() ? in->old[off] : 0;
        else beat[b] = env.src[(base + off / kRegBytes) % 32][off % kRegBytes];
      }
      return beat;
    };
    std::vector<uint8_t> vs1 = beat_of(in->vs1_reg, in->vs1_log, 0);
    std::vector<uint8_t> vs2 = beat_of(in->vs2_reg, in->vs2_log, 0);
    std::vector<uint8_t> vd(32);
    if (in->shape == ShapeMaskDest) {
      unsigned offset = first_elem / 256 * 32;
      for (unsigned b = 0; b < 32; b++) vd[b] = in->old[offset + b];
    } else {
      vd = beat_of(0, in->vd_log, 1);
    }
    for (unsigned b = 0; b < 32; b++) {
      set_bits(d.vs1_i, 256 * port + 8 * b, 8, vs1[b]);
      set_bits(d.vs2_i, 256 * port + 8 * b, 8, vs2[b]);
      set_bits(d.vd_i, 256 * port + 8 * b, 8, vd[b]);
    }
    auto source_poison = [&](unsigned base, unsigned log) -> unsigned {
      unsigned off = (first_elem << log) / 32 * 32;
      return env.src_poison[(base + off / kRegBytes) % 32][(off % kRegBytes) / 32];
    };
    unsigned vd_beat = in->shape == ShapeMaskDest ? first_elem / 256
                                                  : ((first_elem << in->vd_log) / 32);
    set_bits(d.vs1_poison_i, 4 * port, 4, source_poison(in->vs1_reg, in->vs1_log));
    set_bits(d.vs2_poison_i, 4 * port, 4, source_poison(in->vs2_reg, in->vs2_log));
    set_bits(d.vd_poison_i, 4 * port, 4, vd_beat < in->old_poison.size() ? in->old_poison[vd_beat] : 0);
    set_bits(d.mask_poison_i, port, 1,
             (env.src_poison[0][first_elem / 256] >> ((first_elem % 256) / 64)) & 1);
    uint32_t mask = 0;
    for (unsigned j = 0; j < 32; j++) mask |= static_cast<uint32_t>(env.v0_bit(first_elem + j)) << j;
    set_bits(d.mask_i, 32 * port, 32, mask);
  }

  void retire_slot(Insn &in) {
    slot_busy[in.port][in.slot] = false;
    auto it = by_rob.find(in.rob_id);
    if (it != by_rob.end() && it->second == &in) by_rob.erase(it);
  }

  void check_done(unsigned port) {
    while (!live[port].empty()) {
      Insn &in = live[port].front();
      if (in.killed) {
        if (active[port] == &in) break;
        retire_slot(in);
        live[port].pop_front();
        continue;
      }
      bool all_written = true;
      for (int c : in.written) all_written &= c == 1;
      if (!in.status_seen || !all_written || active[port] == &in) break;
      bool same = in.got == in.expect;
      bool poison_same = in.got_poison == in.expect_poison;
      bool expect_exc = false;
      for (uint8_t p : in.expect_poison) expect_exc |= p != 0;
      poisoned += expect_exc;
      check.expect(poison_same && in.status_exc == expect_exc, [&] {
        std::printf("port %u op %u sew %u lmul %d vl %u vstart %u masked %u scalar %u: poison "
                    "%s exc %u/%u\n", in.port, in.op, in.sew_log, in.lmul_log, in.vl, in.vstart,
                    in.masked, in.use_scalar, poison_same ? "ok" : "MISMATCH", in.status_exc,
                    expect_exc);
        for (unsigned b = 0; b < in.got_poison.size(); b++) {
          std::printf("  beat %u: got %x expected %x\n", b, in.got_poison[b], in.expect_poison[b]);
        }
      });
      check.expect(same && in.status_vxsat == in.expect_vxsat, [&] {
        std::printf("port %u op %u sew %u lmul %d vl %u vstart %u masked %u vta %u vma %u "
                    "scalar %u vxrm %u: data %s vxsat %u/%u exc %u\n",
                    in.port, in.op, in.sew_log, in.lmul_log, in.vl, in.vstart, in.masked, in.vta,
                    in.vma, in.use_scalar, in.vxrm, same ? "ok" : "MISMATCH", in.status_vxsat,
                    in.expect_vxsat, in.status_exc);
        for (unsigned i = 0; i < in.got.size() && !same; i++) {
          if (in.got[i] != in.expect[i]) {
            std::printf("  first difference at byte %u: got %02x expected %02x\n", i, in.got[i],
                        in.expect[i]);
            break;
          }
        }
      });
      saturating += in.expect_vxsat;
      divides += in.port == 1 && in.op >= MulDivu;
      verified++;
      retire_slot(in);
      live[port].pop_front();
    }
  }

  void flush(bool all, unsigned rob_id) {
    Vialu_tb &d = *dut;
    d.flush_valid_i = 1;
    d.flush_all_i = all;
    d.flush_rob_id_i = rob_id;
    auto younger_or_same = [&](unsigned id) {
      unsigned dist_id = (id - rob_id) & 63;
      return dist_id < 32;
    };
    for (unsigned p = 0; p < 2; p++) {
      for (Insn &in : live[p]) {
        if (!in.killed && (all || younger_or_same(in.rob_id))) {
          in.killed = true;
          by_rob.erase(in.rob_id);
          killed++;
        }
      }
    }
    if (!all) next_rob = rob_id;
    flushes++;
  }

  int run(unsigned long instructions, bool with_flush) {
    Vialu_tb &d = *dut;
    for (auto &reg : env.src) for (auto &b : reg) b = static_cast<uint8_t>(env.rng.next());
    for (auto &reg : env.src_poison) {
      for (auto &p : reg) p = env.poison_test && env.rng.below(6) == 0 ? 1u << env.rng.below(4) : 0;
    }
    for (unsigned long n = 0; n < instructions; n++) {
      unsigned port = only_port >= 0 ? static_cast<unsigned>(only_port) : env.rng.below(2);
      pending[port].push_back(random_insn(env, port));
    }
    d.rst_ni = 0;
    d.clk_i = 0;
    d.eval();
    tick();
    d.rst_ni = 1;
    d.eval();

    unsigned long idle = 0;
    while ((!pending[0].empty() || !pending[1].empty() || !live[0].empty() || !live[1].empty()) &&
           idle < 20000) {
      d.flush_valid_i = 0;
      // The sequencer drops a killed beat in the cycle after the flush
      for (unsigned p = 0; p < 2; p++) {
        if (!active[p] || active[p]->killed) {
          active[p] = nullptr;
          holding[p] = false;
          start(p);
        }
      }
      if (with_flush && env.rng.below(300) == 0) {
        std::vector<unsigned> ids;
        for (unsigned p = 0; p < 2; p++)
          for (Insn &in : live[p]) if (!in.killed) ids.push_back(in.rob_id);
        if (!ids.empty()) {
          bool all = env.rng.below(4) == 0;
          flush(all, ids[env.rng.below(ids.size())]);
        }
      }
      for (unsigned p = 0; p < 2; p++) drive(p);
      d.wr_ready_i = env.rng.below(4) ? (env.rng.below(4) ? 3 : 1) : 2;
      d.eval();

      bool progress = false;
      for (unsigned p = 0; p < 2; p++) {
        // Writes
        if ((d.wr_valid_o >> p) & 1 && (d.wr_ready_i >> p) & 1) {
          progress = true;
          port_writes[p]++;
          unsigned rob = static_cast<unsigned>(get_bits(d.wr_rob_id_o, 6 * p, 6));
          unsigned preg = static_cast<unsigned>(get_bits(d.wr_preg_o, 6 * p, 6));
          unsigned beat = (d.wr_beat_o >> p) & 1;
          auto it = by_rob.find(rob);
          bool known = it != by_rob.end() && !it->second->killed && it->second->port == p;
          check.expect(known, [&] { std::printf("write for unknown or killed rob %u\n", rob); });
          if (known) {
            Insn &in = *it->second;
            unsigned reg = preg - slot_base(p, in.slot);
            bool inside = preg >= slot_base(p, in.slot) && reg < in.dest_regs;
            check.expect(inside, [&] { std::printf("write to preg %u outside group\n", preg); });
            if (inside) {
              in.written[2 * reg + beat]++;
              in.got_poison[2 * reg + beat] =
                  static_cast<uint8_t>(get_bits(d.wr_poison_o, 4 * p, 4));
              for (unsigned b = 0; b < 32; b++) {
                in.got[reg * kRegBytes + beat * 32 + b] =
                    static_cast<uint8_t>(get_bits(d.wr_data_o, 256 * p + 8 * b, 8));
              }
            }
          }
        }
        // Status
        if ((d.status_valid_o >> p) & 1) {
          progress = true;
          unsigned rob = static_cast<unsigned>(get_bits(d.status_rob_id_o, 6 * p, 6));
          auto it = by_rob.find(rob);
          bool known = it != by_rob.end() && !it->second->killed && !it->second->status_seen;
          check.expect(known, [&] { std::printf("status for unknown, killed or done rob %u\n", rob); });
          if (known) {
            it->second->status_seen = true;
            it->second->status_vxsat = (d.status_vxsat_o >> p) & 1;
            it->second->status_exc = (d.status_exc_o >> p) & 1;
          }
        }
        // Beat handshake
        if ((d.beat_valid_i >> p) & 1 && (d.beat_ready_o >> p) & 1) {
          progress = true;
          port_beats[p]++;
          holding[p] = false;
          if (active[p] && ++active_egrp[p] == active[p]->egrps) active[p] = nullptr;
        }
      }
      tick();
      for (unsigned p = 0; p < 2; p++) check_done(p);
      idle = progress ? 0 : idle + 1;
    }
    check.expect(idle < 20000, [&] { std::printf("no progress for 20000 cycles at %lu\n", cycle); });
    std::printf("ialu_test: %lu verified, %lu killed in %lu flushes, %lu with vxsat, %lu divides, "
                "%lu poisoned, %lu cycles, beats %lu/%lu, writes %lu/%lu\n",
                verified, killed, flushes, saturating, divides, poisoned, cycle, port_beats[0], port_beats[1],
                port_writes[0], port_writes[1]);
    dut->final();
    return check.finish(with_flush ? "ialu_test flush" : env.poison_test ? "ialu_test poison" : "ialu_test");
  }
};

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Harness harness;
  unsigned long instructions = 3000;
  bool with_flush = false;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--flush") with_flush = true;
    else if (arg == "--poison") harness.env.poison_test = true;
    else if (arg == "--alu") harness.only_port = 0;
    else if (arg == "--mul") harness.only_port = 1;
    else if (arg[0] != '+') instructions = std::strtoul(argv[i], nullptr, 0);
  }
  return harness.run(instructions, with_flush);
}

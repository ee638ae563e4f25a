// ============================================================================
// ncv_dispatch_test.cpp
// Decode cases and front-end kill checks for dispatch
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <optional>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vncv_dispatch_tb.h"
#include "verilated.h"

namespace {

// ----------------------------------------------------------------------------
// Encodings
// ----------------------------------------------------------------------------

enum : uint32_t { OPIVV = 0, OPFVV = 1, OPMVV = 2, OPIVI = 3, OPIVX = 4, OPFVF = 5, OPMVX = 6, OPCFG = 7 };
enum : uint32_t { W8 = 0, W16 = 5, W32 = 6, W64 = 7 };
enum : uint32_t { MOP_UNIT = 0, MOP_IDX_UNORD = 1, MOP_STRIDED = 2, MOP_IDX_ORD = 3 };
enum : uint32_t { UMOP_NORMAL = 0, UMOP_WHOLE = 8, UMOP_MASK = 11, UMOP_FAULT_FIRST = 16 };

// vlmul field and the eew codes of the micro-op
enum : unsigned { M1 = 0, M2 = 1, M4 = 2, M8 = 3, MF8 = 5, MF4 = 6, MF2 = 7 };
enum : unsigned { E8 = 0, E16 = 1, E32 = 2, E64 = 3 };
enum : unsigned { FU_ALU = 1, FU_MUL = 2, FU_FPU = 3, FU_PERM = 4, FU_LOAD = 5, FU_STORE = 6 };
enum : unsigned { KIND_NORMAL = 0, KIND_WHOLE = 1, KIND_MASK = 2, KIND_FAULT_FIRST = 3 };

constexpr bool kMasked = true;

uint32_t opv(uint32_t funct6, uint32_t funct3, uint32_t vd, uint32_t vs2, uint32_t vs1, bool masked = false) {
  return funct6 << 26 | (masked ? 0u : 1u) << 25 | vs2 << 20 | (vs1 & 31u) << 15 | funct3 << 12 | vd << 7 | 0x57u;
}

uint32_t vmem(bool store, uint32_t nf, uint32_t mop, uint32_t field24, uint32_t width, uint32_t vd,
              bool masked = false) {
  const uint32_t opcode = store ? 0x27u : 0x07u;
  return nf << 29 | mop << 26 | (masked ? 0u : 1u) << 25 | field24 << 20 | 10u << 15 | width << 12 | vd << 7 |
         opcode;
}

uint32_t vload(uint32_t nf, uint32_t mop, uint32_t field24, uint32_t width, uint32_t vd, bool masked = false) {
  return vmem(false, nf, mop, field24, width, vd, masked);
}

uint32_t vstore(uint32_t nf, uint32_t mop, uint32_t field24, uint32_t width, uint32_t vd, bool masked = false) {
  return vmem(true, nf, mop, field24, width, vd, masked);
}

// ----------------------------------------------------------------------------
// Requests and expectations
// ----------------------------------------------------------------------------

struct Request {
  uint32_t insn = 0;
  uint64_t rs1 = 0x1234;
  uint64_t rs2 = 0x40;
  unsigned sew = 32;
  unsigned lmul = M1;
  bool vta = true;
  bool vma = true;
  bool vill = false;
  unsigned vsew_raw = 8;  // set below 8 to force a raw vsew field
  unsigned vl = 16;
  unsigned vstart = 0;
  unsigned frm = 0;
  unsigned tags = 0;

  uint32_t vtype() const {
    unsigned vsew = vsew_raw < 8 ? vsew_raw : (sew == 8 ? 0u : sew == 16 ? 1u : sew == 32 ? 2u : 3u);
    return (vill ? 1u : 0u) << 8 | (vma ? 1u : 0u) << 7 | (vta ? 1u : 0u) << 6 | vsew << 3 | lmul;
  }
};

struct Operand {
  bool valid;
  unsigned base;
  unsigned eew;
  unsigned emul;
  bool mask;

  static Operand from(uint32_t bits) {
    return Operand{(bits >> 11 & 1) != 0, bits >> 6 & 31, bits >> 4 & 3, bits >> 1 & 7, (bits & 1) != 0};
  }
};

struct Uop {
  unsigned fu, op;
  bool illegal;
  Operand vs1, vs2, vd;
  bool vd_write, vd_read, masked, use_scalar, vta, no_exec, scalar_dest;
  uint64_t scalar;
  unsigned vl, kind, nf, tags;
};

struct Expect {
  bool illegal = false;
  std::optional<unsigned> fu, vl, kind, nf;
  std::optional<bool> vd_write, vd_read, no_exec, vta, scalar_dest, masked, vs2_valid;
  std::optional<uint64_t> scalar;
  std::optional<Operand> vd, vs2, vs1;
};

struct Case {
  std::string name;
  Request req;
  Expect expect;

  Case(std::string case_name, Request request, bool illegal) : name(std::move(case_name)), req(request) {
    expect.illegal = illegal;
  }
  Case& fu(unsigned value) { expect.fu = value; return *this; }
  Case& vl(unsigned value) { expect.vl = value; return *this; }
  Case& kind(unsigned value) { expect.kind = value; return *this; }
  Case& nf(unsigned value) { expect.nf = value; return *this; }
  Case& vd_write(bool value) { expect.vd_write = value; return *this; }
  Case& vd_read(bool value) { expect.vd_read = value; return *this; }
  Case& no_exec(bool value) { expect.no_exec = value; return *this; }
  Case& vta(bool value) { expect.vta = value; return *this; }
  Case& scalar_dest(bool value) { expect.scalar_dest = value; return *this; }
  Case& masked(bool value) { expect.masked = value; return *this; }
  Case& scalar(uint64_t value) { expect.scalar = value; return *this; }
  Case& no_vs2() { expect.vs2_valid = false; return *this; }
  Case& vd(unsigned base, unsigned eew, unsigned emul, bool mask = false) {
    expect.vd = Operand{true, base, eew, emul, mask};
    return *this;
  }
  Case& vs2(unsigned base, unsigned eew, unsigned emul, bool mask = false) {
    expect.vs2 = Operand{true, base, eew, emul, mask};
    return *this;
  }
  Case& vs1(unsigned base, unsigned eew, unsigned emul, bool mask = false) {
    expect.vs1 = Operand{true, base, eew, emul, mask};
    return *this;
  }
};

Request with(uint32_t insn) {
  Request req;
  req.insn = insn;
  return req;
}

Request with(uint32_t insn, unsigned sew, unsigned lmul) {
  Request req = with(insn);
  req.sew = sew;
  req.lmul = lmul;
  return req;
}

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vncv_dispatch_tb{context}) {}
  ~Bench() { dut_->final(); }

  Vncv_dispatch_tb& dut() { return *dut_; }
  uint64_t cycle() const { return cycle_; }

  void reset() {
    auto& d = *dut_;
    d.dispatch_valid_i = 0;
    d.kill_valid_i = 0;
    d.kill_all_i = 0;
    d.resolve_valid_i = 0;
    d.vrf_init_done_i = 0;
    d.ckpt_valid_i = 0;
    d.flush_valid_i = 0;
    d.flush_all_i = 0;
    d.flush_rob_id_i = 0;
    d.uop_ready_i = 0;
    d.clk_i = 0;
    d.rst_ni = 1;
    d.eval();
    d.rst_ni = 0;
    d.eval();
    for (int i = 0; i < 3; i++) tick();
    d.rst_ni = 1;
    d.eval();
    tick();
  }

  void drive(const Request& req) {
    auto& d = *dut_;
    d.insn_i = req.insn;
    d.rs1_i = req.rs1;
    d.rs2_i = req.rs2;
    d.vtype_i = req.vtype();
    d.vl_i = req.vl;
    d.vstart_i = req.vstart;
    d.frm_i = req.frm;
    d.vxrm_i = 0;
    d.tags_i = req.tags;
  }

  Uop sample() const {
    const auto& d = *dut_;
    Uop uop{};
    uop.fu = d.fu_o;
    uop.op = d.op_o;
    uop.illegal = d.illegal_o;
    uop.vs1 = Operand::from(d.vs1_o);
    uop.vs2 = Operand::from(d.vs2_o);
    uop.vd = Operand::from(d.vd_o);
    uop.vd_write = d.vd_write_o;
    uop.vd_read = d.vd_read_o;
    uop.masked = d.masked_o;
    uop.use_scalar = d.use_scalar_o;
    uop.vta = d.vta_o;
    uop.no_exec = d.no_exec_o;
    uop.scalar_dest = d.scalar_dest_o;
    uop.scalar = d.scalar_o;
    uop.vl = d.vl_o;
    uop.kind = d.mem_kind_o;
    uop.nf = d.mem_nf_o;
    uop.tags = d.tags_o;
    return uop;
  }

  // Inputs are set between edges, outputs read after eval
  void tick() {
    auto& d = *dut_;
    d.clk_i = 1;
    d.eval();
    d.clk_i = 0;
    d.eval();
    cycle_++;
  }

 private:
  std::unique_ptr<Vncv_dispatch_tb> dut_;
  uint64_t cycle_ = 0;
};

int failures = 0;

void fail(const std::string& name, const char* what, uint64_t got, uint64_t want) {
  std::printf("FAIL %-40s %s: got %#llx, expected %#llx\n", name.c_str(), what, static_cast<unsigned long long>(got),
              static_cast<unsigned long long>(want));
  failures++;
}

template <typename T>
void check(const std::string& name, const char* what, T got, const std::optional<T>& want) {
  if (want && got != *want) fail(name, what, static_cast<uint64_t>(got), static_cast<uint64_t>(*want));
}

void check_operand(const std::string& name, const char* what, const Operand& got, const std::optional<Operand>& want) {
  if (!want) return;
  const std::string label = name + " " + what;
  if (!got.valid) fail(label, "valid", 0, 1);
  if (got.base != want->base) fail(label, "base", got.base, want->base);
  if (got.mask != want->mask) fail(label, "mask", got.mask, want->mask);
  if (!want->mask && got.eew != want->eew) fail(label, "eew", got.eew, want->eew);
  if (!want->mask && got.emul != want->emul) fail(label, "emul", got.emul, want->emul);
}

// ----------------------------------------------------------------------------
// Decode cases
// ----------------------------------------------------------------------------

std::vector<Case> decode_cases() {
  std::vector<Case> cases;
  auto add = [&](Case c) { cases.push_back(std::move(c)); };
  Request req;

  // Single-width arithmetic, tail and mask policy
  add(Case("vadd.vv", with(opv(0x00, OPIVV, 2, 4, 6)), false)
          .fu(FU_ALU).vd(2, E32, M1).vs2(4, E32, M1).vs1(6, E32, M1).vd_write(true).vd_read(false).vl(16));
  req = with(opv(0x00, OPIVV, 2, 4, 6));
  req.vta = false;
  req.vl = 8;
  add(Case("vadd.vv tail undisturbed", req, false).vd_read(true));
  req.vl = 16;
  add(Case("vadd.vv undisturbed, no tail", req, false).vd_read(false));
  add(Case("vadd.vv masked into v0", with(opv(0x00, OPIVV, 0, 4, 6, kMasked)), true));
  req = with(opv(0x00, OPIVV, 2, 4, 6, kMasked));
  req.vma = false;
  add(Case("vadd.vv mask undisturbed", req, false).masked(true).vd_read(true));
  req.vma = true;
  add(Case("vadd.vv mask agnostic", req, false).masked(true).vd_read(false));
  add(Case("vadd.vi sign-extended", with(opv(0x00, OPIVI, 2, 4, 0x1d)), false).scalar(~uint64_t{2}));
  add(Case("vsll.vi zero-extended", with(opv(0x25, OPIVI, 2, 4, 31)), false).scalar(31));
  add(Case("vadd.vx scalar", with(opv(0x00, OPIVX, 2, 4, 11)), false).scalar(0x1234));
  add(Case("vmacc.vv reads vd", with(opv(0x2d, OPMVV, 2, 4, 6)), false).fu(FU_MUL).vd_read(true));
  req = with(opv(0x00, OPIVV, 2, 4, 6));
  req.vstart = 2;
  add(Case("vadd.vv vstart 2", req, false).vd_read(true));

  // Widening, narrowing and extension
  add(Case("vwadd.vv SEW 8", with(opv(0x31, OPMVV, 2, 4, 6), 8, M1), false)
          .vd(2, E16, M2).vs2(4, E8, M1).vs1(6, E8, M1));
  add(Case("vwadd.vv odd vd", with(opv(0x31, OPMVV, 3, 4, 6), 8, M1), true));
  add(Case("vwadd.vv SEW 64", with(opv(0x31, OPMVV, 2, 4, 6), 64, M1), true));
  add(Case("vwadd.vv LMUL 8", with(opv(0x31, OPMVV, 0, 8, 16), 8, M8), true));
  add(Case("vwadd.vv source at top", with(opv(0x31, OPMVV, 2, 3, 6), 8, M1), false));
  add(Case("vwadd.vv source at bottom", with(opv(0x31, OPMVV, 2, 2, 6), 8, M1), true));
  add(Case("vwadd.vv fractional source", with(opv(0x31, OPMVV, 2, 2, 6), 8, MF2), true));
  add(Case("vwadd.wv", with(opv(0x35, OPMVV, 2, 2, 6), 8, M1), false).vd(2, E16, M2).vs2(2, E16, M2));
  add(Case("vnsrl.wi v0, v0, 3", with(opv(0x2c, OPIVI, 0, 0, 3)), false).vs2(0, E64, M2).vd(0, E32, M1).scalar(3));
  add(Case("vnsrl.wi v1, v0, 3", with(opv(0x2c, OPIVI, 1, 0, 3)), true));
  add(Case("vzext.vf4 v0, v6 LMUL 8", with(opv(0x12, OPMVV, 0, 6, 4), 32, M8), false).vs2(6, E8, M2));
  add(Case("vzext.vf4 v0, v4 LMUL 8", with(opv(0x12, OPMVV, 0, 4, 4), 32, M8), true));
  add(Case("vsext.vf8 SEW 32", with(opv(0x12, OPMVV, 2, 4, 3), 32, M1), true));
  req = with(opv(0x2c, OPIVI, 2, 4, 1), 16, MF2);
  add(Case("vnsrl.wi into a fraction", req, false).vd_read(true));
  req = with(opv(0x00, OPIVV, 2, 4, 6), 32, MF2);
  req.vl = 8;
  add(Case("vadd.vv LMUL 1/2 agnostic", req, false).vd_read(false));

  // Mask destinations and carries
  req = with(opv(0x18, OPIVV, 4, 4, 8), 32, M4);
  req.vta = false;
  add(Case("vmseq.vv v4, v4 LMUL 4", req, false).vd(4, E32, M1, true).vta(true).vd_read(false));
  add(Case("vmseq.vv v5, v4 LMUL 4", with(opv(0x18, OPIVV, 5, 4, 8), 32, M4), true));
  add(Case("vmseq.vv masked into v0", with(opv(0x18, OPIVV, 0, 4, 8, kMasked)), false));
  req = with(opv(0x10, OPIVV, 2, 4, 6, kMasked));
  req.vma = false;
  add(Case("vadc.vvm", req, false).masked(true).vd_read(false));
  add(Case("vadc.vvm into v0", with(opv(0x10, OPIVV, 0, 4, 6, kMasked)), true));
  add(Case("vadc without v0", with(opv(0x10, OPIVV, 2, 4, 6)), true));
  add(Case("vmadc.vvm into v0", with(opv(0x11, OPIVV, 0, 4, 6, kMasked)), false).masked(true));
  req = with(opv(0x17, OPIVV, 2, 4, 6, kMasked));
  req.vma = false;
  add(Case("vmerge.vvm", req, false).vd_read(false));
  add(Case("vmv.v.i", with(opv(0x17, OPIVI, 2, 0, 5)), false).no_vs2().scalar(5));
  add(Case("vmv.v.v with vs2", with(opv(0x17, OPIVV, 2, 4, 6)), true));
  add(Case("vfmerge.vfm into v0", with(opv(0x17, OPFVF, 0, 4, 1, kMasked)), true));

  // Permutes
  add(Case("vrgather.vv vd on vs2", with(opv(0x0c, OPIVV, 2, 2, 4)), true));
  add(Case("vrgather.vv vd on vs1", with(opv(0x0c, OPIVV, 2, 4, 2)), true));
  add(Case("vrgather.vv", with(opv(0x0c, OPIVV, 2, 4, 6)), false).fu(FU_PERM));
  add(Case("vrgather.vi zero-extended", with(opv(0x0c, OPIVI, 2, 4, 31)), false).scalar(31));
  add(Case("vrgatherei16.vv SEW 8", with(opv(0x0e, OPIVV, 2, 4, 6), 8, M1), false).vs1(6, E16, M2));
  add(Case("vrgatherei16.vv odd index", with(opv(0x0e, OPIVV, 2, 4, 7), 8, M1), true));
  add(Case("vslideup.vx onto source", with(opv(0x0e, OPIVX, 2, 2, 11)), true));
  add(Case("vslideup.vx", with(opv(0x0e, OPIVX, 2, 4, 11)), false).vd_read(true));
  add(Case("vslidedown.vx onto source", with(opv(0x0f, OPIVX, 2, 2, 11)), false).vd_read(false));
  add(Case("vslide1up.vx", with(opv(0x0e, OPMVX, 2, 4, 11)), false).vd_read(false));
  add(Case("vcompress.vm", with(opv(0x17, OPMVV, 2, 4, 6)), false).vd_read(true).vs1(6, 0, 0, true));
  req = with(opv(0x17, OPMVV, 2, 4, 6));
  req.vstart = 1;
  req.vl = 16;
  add(Case("vcompress.vm vstart 1", req, true));
  add(Case("vcompress.vm masked", with(opv(0x17, OPMVV, 2, 4, 6, kMasked)), true));
  add(Case("vcompress.vm vd on mask", with(opv(0x17, OPMVV, 2, 4, 2)), true));

  // Reductions
  add(Case("vredsum.vs masked into v0", with(opv(0x00, OPMVV, 0, 8, 0, kMasked), 32, M8), false)
          .vd(0, E32, M1).vs1(0, E32, M1).vs2(8, E32, M8).vd_read(true));
  req = with(opv(0x00, OPMVV, 2, 8, 4), 32, M8);
  req.vstart = 1;
  add(Case("vredsum.vs vstart 1", req, true));
  add(Case("vredsum.vs odd scalar regs", with(opv(0x00, OPMVV, 3, 8, 5), 32, M8), false));
  add(Case("vwredsum.vs SEW 64", with(opv(0x31, OPIVV, 2, 8, 4), 64, M1), true));
  add(Case("vwredsum.vs SEW 32", with(opv(0x31, OPIVV, 2, 8, 4), 32, M2), false).vd(2, E64, M1).vs1(4, E64, M1));

  // Scalar results and empty bodies
  req = with(opv(0x10, OPMVV, 10, 2, 0x10));
  req.vl = 0;
  add(Case("vcpop.m vl 0", req, false).no_exec(true).scalar(0).scalar_dest(true).vd_write(false));
  req = with(opv(0x10, OPMVV, 10, 2, 0x11));
  req.vl = 0;
  add(Case("vfirst.m vl 0", req, false).no_exec(true).scalar(~uint64_t{0}).scalar_dest(true));
  req = with(opv(0x10, OPMVV, 10, 2, 0x10));
  req.vl = 5;
  add(Case("vcpop.m vl 5", req, false).no_exec(false).scalar_dest(true).vd_write(false));
  req.vstart = 1;
  add(Case("vcpop.m vstart 1", req, true));
  req = with(opv(0x10, OPMVV, 10, 2, 0));
  req.vl = 0;
  add(Case("vmv.x.s vl 0", req, false).no_exec(false).scalar_dest(true).vd_write(false));
  add(Case("vmv.x.s masked", with(opv(0x10, OPMVV, 10, 2, 0, kMasked)), true));
  req = with(opv(0x10, OPMVX, 3, 0, 11));
  req.vl = 0;
  add(Case("vmv.s.x vl 0", req, false).no_exec(true).vd_write(false));
  req = with(opv(0x10, OPMVX, 3, 0, 11), 32, M8);
  req.vl = 4;
  add(Case("vmv.s.x odd vd LMUL 8", req, false).vd(3, E32, M1).vd_read(true));
  add(Case("vmv.s.x with vs2", with(opv(0x10, OPMVX, 3, 4, 11)), true));
  req = with(opv(0x00, OPIVV, 2, 4, 6));
  req.vl = 0;
  add(Case("vadd.vv vl 0", req, false).no_exec(true).vd_write(false));
  req.vl = 5;
  req.vstart = 5;
  add(Case("vadd.vv vstart at vl", req, false).no_exec(true).vd_write(false));

  // Floating point
  add(Case("vfadd.vv SEW 32", with(opv(0x00, OPFVV, 2, 4, 6)), false).fu(FU_FPU));
  add(Case("vfadd.vv SEW 16", with(opv(0x00, OPFVV, 2, 4, 6), 16, M1), true));
  req = with(opv(0x00, OPFVV, 2, 4, 6));
  req.frm = 5;
  add(Case("vfadd.vv frm 5", req, true));
  req.frm = 4;
  add(Case("vfadd.vv frm 4", req, false));
  req.frm = 7;
  req.vl = 0;
  add(Case("vfadd.vv frm 7 at vl 0", req, true));
  add(Case("vfwadd.vv SEW 32", with(opv(0x30, OPFVV, 2, 4, 6)), false).vd(2, E64, M2));
  add(Case("vfwadd.vv SEW 16", with(opv(0x30, OPFVV, 2, 4, 6), 16, M1), true));
  add(Case("vfwcvt.f.x.v SEW 16", with(opv(0x12, OPFVV, 2, 4, 0x0b), 16, M1), false).vd(2, E32, M2));
  add(Case("vfwcvt.f.f.v SEW 16", with(opv(0x12, OPFVV, 2, 4, 0x0c), 16, M1), true));
  add(Case("vfncvt.x.f.w SEW 16", with(opv(0x12, OPFVV, 2, 4, 0x11), 16, M1), false).vs2(4, E32, M2));
  add(Case("vfncvt.f.f.w SEW 16", with(opv(0x12, OPFVV, 2, 4, 0x14), 16, M1), true));
  add(Case("vfncvt.f.f.w SEW 32", with(opv(0x12, OPFVV, 2, 4, 0x14), 32, M1), false));
  req = with(opv(0x10, OPFVV, 1, 2, 0), 64, M1);
  req.vl = 0;
  add(Case("vfmv.f.s vl 0", req, false).no_exec(false).scalar_dest(true));

  // Loads and stores
  add(Case("vle32.v", with(vload(0, MOP_UNIT, UMOP_NORMAL, W32, 8)), false)
          .fu(FU_LOAD).vd(8, E32, M1).kind(KIND_NORMAL).scalar(0x1234));
  add(Case("vle64.v SEW 8 at v8", with(vload(0, MOP_UNIT, 0, W64, 8), 8, M1), false).vd(8, E64, M8));
  add(Case("vle64.v SEW 8 at v4", with(vload(0, MOP_UNIT, 0, W64, 4), 8, M1), true));
  add(Case("vle64.v SEW 8 LMUL 2", with(vload(0, MOP_UNIT, 0, W64, 8), 8, M2), true));
  add(Case("vlseg3e32.v v30", with(vload(2, MOP_UNIT, 0, W32, 30)), true));
  add(Case("vlseg3e32.v v29", with(vload(2, MOP_UNIT, 0, W32, 29)), false).nf(2));
  add(Case("vlseg2e32.v LMUL 4", with(vload(1, MOP_UNIT, 0, W32, 8), 32, M4), false));
  add(Case("vlseg3e32.v LMUL 4", with(vload(2, MOP_UNIT, 0, W32, 8), 32, M4), true));
  req = with(vload(1, MOP_UNIT, UMOP_WHOLE, W32, 2));
  req.vill = true;
  add(Case("vl2re32.v with vill", req, false).kind(KIND_WHOLE).vl(32).vd(2, E32, M1).nf(1));
  add(Case("vl2re32.v odd vd", with(vload(1, MOP_UNIT, UMOP_WHOLE, W32, 3)), true));
  add(Case("vl3re32.v", with(vload(2, MOP_UNIT, UMOP_WHOLE, W32, 4)), true));
  add(Case("vl2re32.v masked", with(vload(1, MOP_UNIT, UMOP_WHOLE, W32, 2, kMasked)), true));
  req = with(vload(1, MOP_UNIT, UMOP_WHOLE, W32, 2));
  req.vstart = 32;
  add(Case("vl2re32.v vstart 32", req, false).no_exec(true));
  req = with(vload(1, MOP_UNIT, UMOP_WHOLE, W32, 2));
  req.vl = 0;
  add(Case("vl2re32.v ignores vl", req, false).no_exec(false).vl(32));
  add(Case("vs1r.v", with(vstore(0, MOP_UNIT, UMOP_WHOLE, W8, 3)), false)
          .fu(FU_STORE).vd_read(true).vd_write(false).vl(64));
  add(Case("vs1r.v width 32", with(vstore(0, MOP_UNIT, UMOP_WHOLE, W32, 3)), true));
  req = with(vload(0, MOP_UNIT, UMOP_MASK, W8, 2));
  req.vl = 17;
  req.vta = false;
  add(Case("vlm.v vl 17", req, false).kind(KIND_MASK).vl(3).vta(true));
  add(Case("vsm.v masked", with(vstore(0, MOP_UNIT, UMOP_MASK, W8, 2, kMasked)), true));
  add(Case("vle8ff.v", with(vload(0, MOP_UNIT, UMOP_FAULT_FIRST, W8, 2)), false).kind(KIND_FAULT_FIRST));
  add(Case("vse8 fault-first sumop", with(vstore(0, MOP_UNIT, UMOP_FAULT_FIRST, W8, 2)), true));
  add(Case("vluxei8.v SEW 32 LMUL 4", with(vload(0, MOP_IDX_UNORD, 2, W8, 8), 32, M4), false)
          .vd(8, E32, M4).vs2(2, E8, M1));
  add(Case("vluxei16.v index at data bottom", with(vload(0, MOP_IDX_UNORD, 2, W16, 2), 32, M2), true));
  add(Case("vluxei16.v index at data top", with(vload(0, MOP_IDX_UNORD, 3, W16, 2), 32, M2), false));
  add(Case("vloxei64.v SEW 8 index at v4", with(vload(0, MOP_IDX_ORD, 4, W64, 2), 8, M1), true));
  add(Case("vluxseg2ei32.v on index", with(vload(1, MOP_IDX_UNORD, 2, W32, 2)), true));
  add(Case("vluxei32.v on index", with(vload(0, MOP_IDX_UNORD, 2, W32, 2)), false));
  add(Case("vlse32.v stride", with(vload(0, MOP_STRIDED, 11, W32, 2)), false).vd(2, E32, M1));

  // Whole-register moves
  add(Case("vmv2r.v", with(opv(0x27, OPIVI, 2, 4, 1)), false).fu(FU_ALU).vd(2, E32, M2).vl(32));
  add(Case("vmv2r.v odd vd", with(opv(0x27, OPIVI, 3, 4, 1)), true));
  add(Case("vmv3r.v", with(opv(0x27, OPIVI, 3, 6, 2)), true));
  req = with(opv(0x27, OPIVI, 2, 4, 1));
  req.vill = true;
  req.vsew_raw = 0;
  req.lmul = M1;
  add(Case("vmv2r.v with vill", req, false).vl(128));

  // Encodings and vtype
  add(Case("vsetvli", with(opv(0x00, OPCFG, 2, 4, 6)), true));
  add(Case("flw", with(vload(0, MOP_UNIT, 0, 2, 2)), true));
  add(Case("OPIVV funct6 000001", with(opv(0x01, OPIVV, 2, 4, 6)), true));
  add(Case("vmxnor in OPMVX", with(opv(0x1f, OPMVX, 2, 4, 11)), true));
  add(Case("vwmaccus.vv", with(opv(0x3e, OPMVV, 2, 4, 6), 8, M1), true));
  add(Case("vfmerge in OPFVV", with(opv(0x17, OPFVV, 2, 4, 6, kMasked)), true));
  add(Case("vmsgt.vv", with(opv(0x1f, OPIVV, 2, 4, 6)), true));
  req = with(opv(0x00, OPIVV, 2, 4, 6));
  req.vill = true;
  add(Case("vadd.vv with vill", req, true));
  req = with(opv(0x00, OPIVV, 2, 4, 6));
  req.vsew_raw = 4;
  add(Case("vadd.vv vsew reserved", req, true));
  add(Case("vadd.vv vlmul reserved", with(opv(0x00, OPIVV, 2, 4, 6), 32, 4), true));
  add(Case("vadd.vv SEW 64 LMUL 1/2", with(opv(0x00, OPIVV, 2, 4, 6), 64, MF2), true));
  add(Case("vadd.vv SEW 32 LMUL 1/2", with(opv(0x00, OPIVV, 2, 4, 6), 32, MF2), false));

  // Mask unary forms
  add(Case("viota.m onto source", with(opv(0x14, OPMVV, 2, 2, 0x10)), true));
  add(Case("viota.m", with(opv(0x14, OPMVV, 2, 4, 0x10)), false).vs2(4, 0, 0, true));
  add(Case("viota.m masked into v0", with(opv(0x14, OPMVV, 0, 4, 0x10, kMasked)), true));
  add(Case("vmsbf.m onto source", with(opv(0x14, OPMVV, 2, 2, 0x01)), true));
  add(Case("vmsbf.m masked into v0", with(opv(0x14, OPMVV, 0, 2, 0x01, kMasked)), true));
  add(Case("vmsbf.m", with(opv(0x14, OPMVV, 3, 2, 0x01)), false).vd(3, 0, 0, true));
  add(Case("vid.v with vs2", with(opv(0x14, OPMVV, 2, 4, 0x11)), true));
  add(Case("vid.v", with(opv(0x14, OPMVV, 2, 0, 0x11)), false).no_vs2());
  add(Case("vmand.mm masked", with(opv(0x19, OPMVV, 2, 4, 6, kMasked)), true));
  add(Case("vmand.mm", with(opv(0x19, OPMVV, 2, 2, 2), 32, M8), false).vd(2, 0, 0, true));

  return cases;
}

// Push one request and return its micro-op, with rename always ready
Uop run_one(Bench& bench, const Request& req) {
  auto& d = bench.dut();
  bench.drive(req);
  d.uop_ready_i = 1;
  d.dispatch_valid_i = 1;
  d.eval();
  for (int wait = 0; !d.dispatch_ready_o; wait++) {
    if (wait > 20) throw std::runtime_error("dispatch never ready");
    bench.tick();
  }
  bench.tick();
  d.dispatch_valid_i = 0;
  d.eval();
  for (int wait = 0; !d.uop_valid_o; wait++) {
    if (wait > 20) throw std::runtime_error("no micro-op");
    bench.tick();
  }
  Uop uop = bench.sample();
  bench.tick();
  return uop;
}

void run_decode_cases(Bench& bench) {
  const auto cases = decode_cases();
  for (const auto& c : cases) {
    const Uop uop = run_one(bench, c.req);
    const Expect& e = c.expect;
    if (uop.illegal != e.illegal) {
      fail(c.name, "illegal", uop.illegal, e.illegal);
      continue;
    }
    if (e.illegal) continue;
    check(c.name, "fu", uop.fu, e.fu);
    check(c.name, "vl", uop.vl, e.vl);
    check(c.name, "kind", uop.kind, e.kind);
    check(c.name, "nf", uop.nf, e.nf);
    check(c.name, "vd_write", uop.vd_write, e.vd_write);
    check(c.name, "vd_read", uop.vd_read, e.vd_read);
    check(c.name, "no_exec", uop.no_exec, e.no_exec);
    check(c.name, "vta", uop.vta, e.vta);
    check(c.name, "scalar_dest", uop.scalar_dest, e.scalar_dest);
    check(c.name, "masked", uop.masked, e.masked);
    check(c.name, "scalar", uop.scalar, e.scalar);
    check(c.name, "vs2 valid", uop.vs2.valid, e.vs2_valid);
    check_operand(c.name, "vd", uop.vd, e.vd);
    check_operand(c.name, "vs2", uop.vs2, e.vs2);
    check_operand(c.name, "vs1", uop.vs1, e.vs1);
  }
  std::printf("decode: %zu cases\n", cases.size());
}

// ----------------------------------------------------------------------------
// Front-end flow
// ----------------------------------------------------------------------------

// Instructions are vadd.vx with a sequence number in x[rs1]
Request numbered(uint64_t seq, unsigned tags = 0) {
  Request req = with(opv(0x00, OPIVX, 2, 4, 11));
  req.rs1 = seq;
  req.tags = tags;
  return req;
}

struct Flow {
  Bench& bench;
  std::deque<Request> to_send;
  std::vector<uint64_t> received;
  std::vector<unsigned> received_tags;

  // One cycle: offer the next request, accept a micro-op if ready
  void step(bool offer, bool ready) {
    auto& d = bench.dut();
    d.dispatch_valid_i = offer && !to_send.empty();
    if (d.dispatch_valid_i) bench.drive(to_send.front());
    d.uop_ready_i = ready;
    d.eval();
    const bool accepted = d.dispatch_valid_i && d.dispatch_ready_o;
    if (d.uop_valid_o && d.uop_ready_i) {
      received.push_back(d.scalar_o);
      received_tags.push_back(d.tags_o);
    }
    bench.tick();
    if (accepted) to_send.pop_front();
    d.kill_valid_i = 0;
    d.kill_all_i = 0;
    d.resolve_valid_i = 0;
    d.flush_valid_i = 0;
    d.flush_all_i = 0;
  }

  void drain(int cycles) {
    for (int i = 0; i < cycles; i++) step(true, true);
  }
};

void expect_sequence(const char* name, const std::vector<uint64_t>& got, const std::vector<uint64_t>& want) {
  if (got == want) return;
  std::printf("FAIL %s: received", name);
  for (auto v : got) std::printf(" %llu", static_cast<unsigned long long>(v));
  std::printf(", expected");
  for (auto v : want) std::printf(" %llu", static_cast<unsigned long long>(v));
  std::printf("\n");
  failures++;
}

void test_init_and_rate(Bench& bench) {
  auto& d = bench.dut();
  bench.reset();
  for (int i = 0; i < 4; i++) {
    d.eval();
    if (d.dispatch_ready_o) fail("init", "ready before VRF clear", 1, 0);
    bench.tick();
  }
  d.vrf_init_done_i = 1;
  bench.tick();
  d.eval();
  if (!d.dispatch_ready_o) fail("init", "ready after VRF clear", 0, 1);

  // Back-to-back accepts give one micro-op per cycle
  Flow flow{bench, {}, {}, {}};
  constexpr unsigned kCount = 64;
  for (unsigned i = 0; i < kCount; i++) flow.to_send.push_back(numbered(i));
  uint64_t first = 0, last = 0;
  for (int c = 0; c < 200 && flow.received.size() < kCount; c++) {
    const size_t before = flow.received.size();
    flow.step(true, true);
    if (flow.received.size() > before) {
      if (before == 0) first = bench.cycle();
      last = bench.cycle();
    }
  }
  std::vector<uint64_t> want(kCount);
  for (unsigned i = 0; i < kCount; i++) want[i] = i;
  expect_sequence("full rate order", flow.received, want);
  if (last - first != kCount - 1) fail("full rate", "cycles for 64 micro-ops", last - first + 1, kCount);
}

void test_backpressure(Bench& bench) {
  std::mt19937_64 rng(0xd15ba7c4ULL);
  Flow flow{bench, {}, {}, {}};
  constexpr unsigned kCount = 2000;
  for (unsigned i = 0; i < kCount; i++) flow.to_send.push_back(numbered(1000 + i));
  for (int c = 0; c < 20000 && flow.received.size() < kCount; c++) flow.step(rng() % 4 != 0, rng() % 3 != 0);
  std::vector<uint64_t> want(kCount);
  for (unsigned i = 0; i < kCount; i++) want[i] = 1000 + i;
  expect_sequence("random backpressure", flow.received, want);
}

// Fill the front end while rename stalls: 1 in decode, 2 and 3 in the skid
void fill_three(Flow& flow, unsigned tags1, unsigned tags2, unsigned tags3) {
  flow.to_send = {numbered(1, tags1), numbered(2, tags2), numbered(3, tags3)};
  for (int c = 0; c < 6; c++) flow.step(true, false);
  if (!flow.to_send.empty()) fail("fill", "requests left", flow.to_send.size(), 0);
}

void test_kills(Bench& bench) {
  auto& d = bench.dut();

  // Tag 1 not yet renamed: discard from its first holder onward
  {
    Flow flow{bench, {}, {}, {}};
    fill_three(flow, 0, 0b0010, 0);
    d.kill_valid_i = 1;
    d.kill_tag_i = 1;
    d.ckpt_valid_i = 0;
    flow.step(false, true);
    flow.to_send = {numbered(4)};
    flow.drain(8);
    expect_sequence("kill without checkpoint", flow.received, {1, 4});
  }

  // Tag held by the decode register itself
  {
    Flow flow{bench, {}, {}, {}};
    fill_three(flow, 0b0100, 0, 0);
    d.kill_valid_i = 1;
    d.kill_tag_i = 2;
    flow.step(false, true);
    flow.drain(8);
    expect_sequence("kill of the oldest", flow.received, {});
  }

  // Open checkpoint: everything here is younger, except a same-cycle accept
  {
    Flow flow{bench, {}, {}, {}};
    flow.to_send = {numbered(1), numbered(2)};
    for (int c = 0; c < 4; c++) flow.step(true, false);
    flow.to_send = {numbered(5)};
    d.kill_valid_i = 1;
    d.kill_tag_i = 3;
    d.ckpt_valid_i = 0b1000;
    flow.step(true, true);
    d.ckpt_valid_i = 0;
    flow.drain(8);
    expect_sequence("kill with checkpoint", flow.received, {5});
  }

  // Kill-all, then the ROB flush a cycle later spares the new instruction
  {
    Flow flow{bench, {}, {}, {}};
    flow.to_send = {numbered(1), numbered(2)};
    for (int c = 0; c < 4; c++) flow.step(true, false);
    flow.to_send = {numbered(6), numbered(7)};
    d.kill_valid_i = 1;
    d.kill_all_i = 1;
    flow.step(true, true);
    d.flush_valid_i = 1;
    d.flush_all_i = 1;
    flow.step(true, true);
    flow.drain(8);
    expect_sequence("kill-all and its flush", flow.received, {6, 7});
  }

  // A trap flush empties the front end, keeping the same-cycle accept
  {
    Flow flow{bench, {}, {}, {}};
    flow.to_send = {numbered(1), numbered(2)};
    for (int c = 0; c < 4; c++) flow.step(true, false);
    flow.to_send = {numbered(8)};
    d.flush_valid_i = 1;
    d.flush_all_i = 1;
    flow.step(true, true);
    flow.drain(8);
    expect_sequence("trap flush", flow.received, {8});
  }

  // A kill of a tag found nowhere changes nothing
  {
    Flow flow{bench, {}, {}, {}};
    fill_three(flow, 0b0001, 0, 0b0001);
    d.kill_valid_i = 1;
    d.kill_tag_i = 2;
    flow.step(false, true);
    flow.drain(8);
    expect_sequence("kill of an absent tag", flow.received, {1, 2, 3});
  }

  // Resolve clears the tag everywhere, including the offer cycle
  {
    Flow flow{bench, {}, {}, {}};
    fill_three(flow, 0b0110, 0b0010, 0b1010);
    d.resolve_valid_i = 1;
    d.resolve_tag_i = 1;
    flow.step(false, true);
    flow.drain(8);
    expect_sequence("resolve order", flow.received, {1, 2, 3});
    const std::vector<unsigned> want_tags = {0b0100, 0b0000, 0b1000};
    if (flow.received_tags != want_tags) fail("resolve", "tag sets", flow.received_tags.size(), 3);

    flow.received.clear();
    flow.received_tags.clear();
    flow.to_send = {numbered(9, 0b0001)};
    for (int c = 0; c < 4; c++) flow.step(true, false);
    d.resolve_valid_i = 1;
    d.resolve_tag_i = 0;
    d.uop_ready_i = 1;
    d.eval();
    if (!d.uop_valid_o || d.tags_o != 0) fail("resolve in offer cycle", "tags", d.tags_o, 0);
    flow.step(false, true);
    flow.drain(4);
  }

  // No micro-op is offered in a kill cycle
  {
    Flow flow{bench, {}, {}, {}};
    flow.to_send = {numbered(1)};
    for (int c = 0; c < 4; c++) flow.step(true, false);
    d.kill_valid_i = 1;
    d.kill_tag_i = 0;
    d.ckpt_valid_i = 0;
    d.uop_ready_i = 1;
    d.eval();
    if (d.uop_valid_o) fail("kill cycle", "uop_valid_o", 1, 0);
    flow.step(false, true);
    flow.drain(4);
    expect_sequence("kill cycle hold", flow.received, {1});
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get());

  bench.reset();
  bench.dut().vrf_init_done_i = 1;
  bench.tick();
  run_decode_cases(bench);

  test_init_and_rate(bench);
  test_backpressure(bench);
  test_kills(bench);

  if (failures != 0) {
    std::printf("dispatch: %d failures\n", failures);
    return 1;
  }
  std::printf("dispatch: pass\n");
  return 0;
}

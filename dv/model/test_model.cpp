// ============================================================================
// test_model.cpp
// Hand-computed checks of the reference model
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <string>

#include "ncv_encode.h"
#include "ncv_fp.h"
#include "ncv_memory.h"
#include "ncv_model.h"

using namespace ncv;
using namespace ncv::enc;

namespace {

int g_checks   = 0;
int g_failures = 0;

void check(bool condition, const std::string &what) {
  g_checks++;
  if (!condition) {
    g_failures++;
    std::printf("FAIL %s\n", what.c_str());
  }
}

void check_eq(uint64_t seen, uint64_t expected, const std::string &what) {
  g_checks++;
  if (seen != expected) {
    g_failures++;
    std::printf("FAIL %s: expected 0x%llx, seen 0x%llx\n", what.c_str(),
                (unsigned long long)expected, (unsigned long long)seen);
  }
}

Request request(uint32_t insn, unsigned sew, int lmul, uint64_t vl, bool vta = false,
                bool vma = false) {
  Request r;
  r.insn  = insn;
  r.vtype = Vtype::make(sew, lmul, vta, vma);
  r.vl    = vl;
  return r;
}

void fill(Model &m, unsigned reg, unsigned sew, unsigned count, uint64_t base, uint64_t step) {
  for (unsigned i = 0; i < count; i++) m.set_element(reg + (i * sew / 8) / kVlenb, sew,
                                                     i % (kVlen / sew), base + i * step);
}

bool illegal(const Request &r) {
  Model        m;
  SparseMemory mem;
  Completion   c = m.execute(r, mem);
  return c.exception && c.cause == CAUSE_ILLEGAL_INSN;
}

// ----------------------------------------------------------------------------
// Integer and fixed point
// ----------------------------------------------------------------------------

void test_integer() {
  SparseMemory mem;
  {
    Model m;
    fill(m, 1, 64, 8, 0, 1);
    fill(m, 2, 64, 8, 100, 1);
    Completion c = m.execute(request(opv(0x00, IVV, 3, 2, 1), 64, 0, 8), mem);
    check(!c.exception, "vadd.vv completes");
    for (unsigned i = 0; i < 8; i++) check_eq(m.element(3, 64, i), 100 + 2 * i, "vadd.vv e64");
  }
  {
    // Tail agnostic written as ones, element 0 to 2 get x + -3
    Model m;
    fill(m, 4, 8, 64, 10, 1);
    m.execute(request(opv(0x00, IVI, 5, 4, 0x1d), 8, 0, 3, true), mem);
    check_eq(m.element(5, 8, 0), 7, "vadd.vi simm -3");
    check_eq(m.element(5, 8, 2), 9, "vadd.vi element 2");
    check_eq(m.element(5, 8, 3), 0xff, "vadd.vi tail agnostic");
    check_eq(m.element(5, 8, 63), 0xff, "vadd.vi last tail");
  }
  {
    // Tail undisturbed and prestart undisturbed
    Model m;
    fill(m, 4, 8, 64, 10, 1);
    fill(m, 5, 8, 64, 0x55, 0);
    Request r = request(opv(0x00, IVI, 5, 4, 1), 8, 0, 6);
    r.vstart  = 2;
    Completion c = m.execute(r, mem);
    check_eq(c.vstart, 0, "completion vstart");
    check_eq(m.element(5, 8, 1), 0x55, "prestart undisturbed");
    check_eq(m.element(5, 8, 2), 13, "first body element");
    check_eq(m.element(5, 8, 6), 0x55, "tail undisturbed");
  }
  {
    Model m;
    m.set_element(1, 8, 0, 250);
    m.set_element(2, 8, 0, 10);
    Completion c = m.execute(request(opv(0x20, IVV, 3, 1, 2), 8, 0, 1), mem);
    check_eq(m.element(3, 8, 0), 255, "vsaddu saturates");
    check(c.vxsat, "vsaddu sets vxsat");
  }
  {
    Model m;
    m.set_element(1, 8, 0, 0x80);
    m.set_element(2, 8, 0, 0x80);
    m.set_element(1, 8, 1, 0x40);
    m.set_element(2, 8, 1, 0x40);
    Completion c = m.execute(request(opv(0x27, IVV, 3, 1, 2), 8, 0, 2), mem);
    check_eq(m.element(3, 8, 0), 0x7f, "vsmul -1 x -1 saturates");
    check_eq(m.element(3, 8, 1), 0x20, "vsmul 0.5 x 0.5");
    check(c.vxsat, "vsmul sets vxsat");
  }
  {
    // 0x105 >> 4 rounds down under rnu, 0x108 >> 4 rounds up
    Model m;
    m.set_element(2, 16, 0, 0x105);
    m.set_element(2, 16, 1, 0x108);
    m.set_element(2, 16, 2, 0x1234);
    Request r   = request(opv(0x2e, IVI, 4, 2, 4), 8, 0, 3);
    r.vxrm      = 0;
    Completion c = m.execute(r, mem);
    check_eq(m.element(4, 8, 0), 0x10, "vnclipu rnu down");
    check_eq(m.element(4, 8, 1), 0x11, "vnclipu rnu up");
    check_eq(m.element(4, 8, 2), 0xff, "vnclipu saturates");
    check(c.vxsat, "vnclipu sets vxsat");
  }
  {
    // (3 + 4) / 2 = 3.5 rounds to 4 under rne and 3 under rdn
    Model m;
    m.set_element(1, 32, 0, 3);
    m.set_element(2, 32, 0, 4);
    Request r = request(opv(0x09, MVV, 3, 1, 2), 32, 0, 1);
    r.vxrm    = 1;
    m.execute(r, mem);
    check_eq(m.element(3, 32, 0), 4, "vaadd rne");
    r.vxrm = 2;
    m.execute(r, mem);
    check_eq(m.element(3, 32, 0), 3, "vaadd rdn");
    r.vxrm = 3;
    m.execute(r, mem);
    check_eq(m.element(3, 32, 0), 3, "vaadd rod");
  }
  {
    // Masked vadd with mask undisturbed and agnostic
    Model m;
    m.set_element(0, 8, 0, 0x05);
    fill(m, 2, 16, 4, 1, 1);
    fill(m, 3, 16, 32, 0x7777, 0);
    m.execute(request(opv(0x00, IVX, 3, 2, 5, false), 16, 0, 4), mem);
    check_eq(m.element(3, 16, 0), 1, "masked active 0");
    check_eq(m.element(3, 16, 1), 0x7777, "masked inactive undisturbed");
    check_eq(m.element(3, 16, 2), 3, "masked active 2");
    m.execute(request(opv(0x00, IVX, 3, 2, 5, false), 16, 0, 4, false, true), mem);
    check_eq(m.element(3, 16, 1), 0xffff, "masked inactive agnostic");
  }
  {
    Model m;
    fill(m, 8, 32, 16, 1, 1);
    m.set_element(1, 32, 0, 1000);
    m.set_element(0, 8, 0, 0xff);
    m.set_element(0, 8, 1, 0x00);
    m.execute(request(opv(0x00, MVV, 2, 8, 1, false), 32, 0, 16), mem);
    check_eq(m.element(2, 32, 0), 1000 + 36, "vredsum masked");
  }
  {
    Model m;
    fill(m, 8, 64, 8, 1, 1);
    Request r = request(opv(0x0e, IVX, 16, 8, 5), 64, 0, 8);
    r.rs1     = 3;
    fill(m, 16, 64, 8, 0xaa, 0);
    m.execute(r, mem);
    check_eq(m.element(16, 64, 2), 0xaa, "vslideup below offset");
    check_eq(m.element(16, 64, 3), 1, "vslideup element 3");
    check_eq(m.element(16, 64, 7), 5, "vslideup element 7");
    r.insn = opv(0x0f, IVX, 17, 8, 5);
    m.execute(r, mem);
    check_eq(m.element(17, 64, 0), 4, "vslidedown element 0");
    check_eq(m.element(17, 64, 4), 8, "vslidedown element 4");
    check_eq(m.element(17, 64, 5), 0, "vslidedown past vlmax");
  }
  {
    Model m;
    m.set_element(4, 32, 0, 0x80000001);
    Request r    = request(opv(0x10, MVV, 1, 4, 0), 32, 0, 0);
    Completion c = m.execute(r, mem);
    check(c.has_scalar, "vmv.x.s returns a scalar at vl 0");
    check_eq(c.scalar, 0xffffffff80000001ull, "vmv.x.s sign-extends");
    c = m.execute(request(opv(0x10, MVV, 1, 4, 0x10), 32, 0, 0), mem);
    check_eq(c.scalar, 0, "vcpop.m at vl 0");
    c = m.execute(request(opv(0x10, MVV, 1, 4, 0x11), 32, 0, 0), mem);
    check_eq(c.scalar, ~0ull, "vfirst.m at vl 0");
    m.set_element(5, 8, 0, 0x28);
    c = m.execute(request(opv(0x10, MVV, 1, 5, 0x11), 32, 0, 8), mem);
    check_eq(c.scalar, 3, "vfirst.m");
    c = m.execute(request(opv(0x10, MVV, 1, 5, 0x10), 32, 0, 8), mem);
    check_eq(c.scalar, 2, "vcpop.m");
    fill(m, 6, 32, 16, 9, 0);
    m.execute(request(opv(0x00, IVI, 6, 4, 1), 32, 0, 0), mem);
    check_eq(m.element(6, 32, 0), 9, "vl 0 writes nothing");
  }
  {
    // vmv.s.x restarted with 0 < vstart < vl keeps its prestart elements
    Model m;
    fill(m, 7, 32, 16, 0x100, 1);
    Request r = request(opv(0x10, MVX, 7, 0, 1), 32, 0, 8, true);
    r.rs1     = 0x55;
    r.vstart  = 3;
    m.execute(r, mem);
    check_eq(m.element(7, 32, 0), 0x100, "vmv.s.x keeps element 0 below vstart");
    check_eq(m.element(7, 32, 2), 0x102, "vmv.s.x keeps the tail below vstart");
    check_eq(m.element(7, 32, 3), 0xffffffff, "vmv.s.x tail from vstart");
    r.vstart = 0;
    m.execute(r, mem);
    check_eq(m.element(7, 32, 0), 0x55, "vmv.s.x writes element 0 at vstart 0");
    check_eq(m.element(7, 32, 1), 0xffffffff, "vmv.s.x tail at vstart 0");
  }
  {
    Model m;
    m.set_element(2, 32, 0, 0xfffffff0);
    m.set_element(1, 32, 0, 0x10);
    m.execute(request(opv(0x3b, MVV, 4, 2, 1), 32, 0, 1), mem);
    check_eq(m.element(4, 64, 0), uint64_t(-0x100), "vwmul signed");
    m.execute(request(opv(0x38, MVV, 4, 2, 1), 32, 0, 1), mem);
    check_eq(m.element(4, 64, 0), 0xfffffff00ull, "vwmulu");
  }
  {
    Model m;
    m.set_element(2, 32, 0, 7);
    m.set_element(1, 32, 0, 0);
    m.set_element(2, 32, 1, 0x80000000);
    m.set_element(1, 32, 1, 0xffffffff);
    m.execute(request(opv(0x21, MVV, 3, 2, 1), 32, 0, 2), mem);
    check_eq(m.element(3, 32, 0), 0xffffffff, "vdiv by zero");
    check_eq(m.element(3, 32, 1), 0x80000000, "vdiv overflow");
    m.execute(request(opv(0x23, MVV, 3, 2, 1), 32, 0, 2), mem);
    check_eq(m.element(3, 32, 0), 7, "vrem by zero");
    check_eq(m.element(3, 32, 1), 0, "vrem overflow");
  }
}

// ----------------------------------------------------------------------------
// Legality
// ----------------------------------------------------------------------------

void test_illegal() {
  Request r = request(opv(0x00, IVV, 3, 2, 1), 64, 0, 8);
  check(!illegal(r), "plain vadd is legal");
  r.vtype.raw = 1ull << 63;
  check(illegal(r), "vill");
  check(illegal(request(opv(0x00, IVV, 3, 2, 1), 64, 1, 8)), "misaligned vd at m2");
  check(illegal(request(opv(0x00, IVV, 2, 3, 1), 64, 1, 8)), "misaligned vs2 at m2");
  r           = request(opv(0x00, IVV, 3, 2, 1), 64, 0, 8);
  r.vtype.raw = 0x04 | (3 << 3);
  check(illegal(r), "reserved vlmul");
  check(illegal(request(opv(0x00, IVV, 3, 2, 1), 64, -1, 4)), "SEW 64 at mf2");
  check(illegal(request(0x00007057u | (1u << 7), 64, 0, 8)), "vsetvli is illegal here");
  check(illegal(request(opv(0x00, IVV, 0, 2, 1, false), 64, 0, 8)), "masked vd = v0");
  check(!illegal(request(opv(0x18, IVV, 0, 2, 1, false), 64, 0, 8)), "masked compare into v0");
  check(illegal(request(opv(0x30, MVV, 2, 2, 1), 32, 0, 8)), "widening vs2 in low half");
  check(illegal(request(opv(0x30, MVV, 2, 4, 2), 32, 0, 8)), "widening vs1 in low half");
  check(!illegal(request(opv(0x30, MVV, 2, 3, 4), 32, 0, 8)), "widening vs2 in high half");
  check(illegal(request(opv(0x30, MVV, 2, 4, 6), 64, 0, 8)), "widening at SEW 64");
  check(illegal(request(opv(0x2c, IVI, 3, 2, 0), 32, 0, 8)), "narrowing vd above source base");
  check(!illegal(request(opv(0x2c, IVI, 2, 2, 0), 32, 0, 8)), "narrowing vd at source base");
  check(illegal(request(opv(0x0c, IVV, 2, 2, 4), 32, 0, 8)), "vrgather vd = vs2");
  check(illegal(request(opv(0x0e, IVX, 2, 2, 4), 32, 0, 8)), "vslideup vd = vs2");
  check(!illegal(request(opv(0x0f, IVX, 2, 2, 4), 32, 0, 8)), "vslidedown vd = vs2");
  check(illegal(request(opv(0x17, MVV, 2, 2, 1), 32, 0, 8)), "vcompress vd = vs2");
  check(illegal(request(opv(0x17, MVV, 2, 4, 1, false), 32, 0, 8)), "masked vcompress");
  r        = request(opv(0x00, MVV, 2, 4, 1), 32, 0, 8);
  r.vstart = 1;
  check(illegal(r), "reduction with vstart 1");
  check(illegal(request(opv(0x00, FVV, 3, 2, 1), 16, 0, 8)), "FP at SEW 16");
  r     = request(opv(0x00, FVV, 3, 2, 1), 64, 0, 8);
  r.frm = 5;
  check(illegal(r), "reserved frm");
  r.insn = opv(0x10, FVV, 3, 2, 0);
  check(illegal(r), "vfmv.f.s under reserved frm");
  r.insn = opv(0x10, FVF, 3, 0, 0);
  check(illegal(r), "vfmv.s.f under reserved frm");
  r.insn = opv(0x18, FVV, 0, 2, 1);
  check(illegal(r), "vmfeq under reserved frm");
  r.vl = 0;
  check(illegal(r), "reserved frm at vl 0");
  r.frm = 4;
  check(!illegal(r), "vmfeq under rmm");
  check(illegal(request(opv(0x30, FVV, 4, 2, 1), 64, 0, 8)), "FP widening at SEW 64");
  check(illegal(request(load(64, 8, 10), 8, 1, 8)), "vle64 at e8 m2, EMUL 16");
  check(!illegal(request(load(64, 8, 10), 8, 0, 8)), "vle64 at e8 m1, EMUL 8");
  check(illegal(request(load(32, 8, 10, UNIT, 0, true, 3), 32, 2, 8)), "segment nf 3 at m4");
  check(illegal(request(load(32, 30, 10, UNIT, 0, true, 3), 32, 0, 8)), "segment past v31");
  check(illegal(request(load(64, 0, 10, UNIT, 0, false), 64, 0, 8)), "masked load into v0");
  check(illegal(request(load(64, 1, 10, UNIT, 0x01), 64, 0, 8)), "reserved lumop");
  check(illegal(request(store(64, 1, 10, UNIT, kLumopFirst), 64, 0, 8)), "store fault-only-first");
  check(illegal(request(load_whole(64, 2, 10, 3), 64, 0, 8)), "whole-register count 3");
  check(illegal(request(load_whole(64, 2, 10, 4), 64, 0, 8)), "whole-register vd misaligned");
  r           = request(load_whole(64, 4, 10, 4), 64, 0, 8);
  r.vtype.raw = 1ull << 63;
  check(!illegal(r), "whole-register load with vill");
  check(illegal(request(load(64, 8, 10, INDEX_UNORD, 8, true, 2), 64, 0, 8)),
        "indexed segment overlaps index");
  check(illegal(request(opv(0x14, MVV, 2, 2, 0x01), 8, 0, 8)), "vmsbf vd = vs2");
  check(illegal(request(opv(0x14, MVV, 0, 2, 0x01, false), 8, 0, 8)), "masked vmsbf into v0");
  check(illegal(request(opv(0x12, MVV, 2, 4, 0x02), 16, 0, 8)), "vzext.vf8 at SEW 16");
  check(illegal(request(opv(0x10, IVV, 2, 4, 1), 32, 0, 8)), "vadc with vm=1");
  check(illegal(request(opv(0x10, IVV, 0, 4, 1, false), 32, 0, 8)), "vadc into v0");
  check(!illegal(request(opv(0x11, IVV, 0, 4, 1, false), 32, 0, 8)), "vmadc into v0");
  check(illegal(request(opv(0x27, IVI, 2, 4, 2), 32, 0, 8)), "vmv3r reserved");
  check(illegal(request(opv(0x01, IVV, 2, 4, 2), 32, 0, 8)), "reserved funct6");
}

// Every form of each unit executes, vstart above zero included
void test_forms_execute() {
  SparseMemory mem;
  struct Case {
    uint32_t    insn;
    unsigned    sew;
    const char *what;
  };
  const Case cases[] = {
      {opv(0x20, FVV, 3, 2, 1), 64, "vfdiv.vv"},
      {opv(0x13, FVV, 3, 2, 0x00), 64, "vfsqrt.v"},
      {opv(0x21, FVF, 3, 2, 1), 32, "vfrdiv.vf"},
      {opv(0x12, FVV, 4, 2, 0x03), 64, "vfcvt.f.x.v"},
      {opv(0x08, FVF, 3, 2, 1), 32, "vfsgnj.vf"},
      {opv(0x18, FVV, 4, 2, 1), 64, "vmfeq.vv"},
      {load(64, 8, 10, STRIDED, 11), 64, "vlse64.v"},
      {load(64, 8, 10, INDEX_UNORD, 2), 64, "vluxei64.v"},
      {store(32, 8, 10, INDEX_ORD, 2), 32, "vsoxei32.v"},
      {load(32, 8, 10, UNIT, 0, true, 2), 32, "vlseg2e32.v"},
      {store(32, 8, 10, UNIT, 0, true, 2), 32, "vsseg2e32.v"},
      {store(16, 8, 10, STRIDED, 11, true, 3), 16, "vssseg3e16.v"},
      {load_ff(64, 8, 10), 64, "vle64ff.v"},
      {opv(0x00, FVV, 3, 2, 1), 64, "vfadd.vv"},
      {opv(0x2c, FVV, 3, 2, 1), 64, "vfmacc.vv"},
      {opv(0x10, FVV, 3, 2, 0), 64, "vfmv.f.s"},
      {opv(0x0c, IVV, 4, 2, 1), 64, "vrgather.vv"},
      {load(64, 8, 10), 64, "vle64.v"},
      {load_whole(64, 8, 10, 2), 64, "vl2re64.v"},
      {load(8, 8, 10, UNIT, 0x0b), 8, "vlm.v"},
  };
  for (const Case &k : cases) {
    Request r = request(k.insn, k.sew, 0, 4);
    r.rs1     = 0x1000;
    r.rs2     = 8;
    r.vstart  = 1;
    Model      m;
    Completion c = m.execute(r, mem);
    check(!(c.exception && c.cause == CAUSE_ILLEGAL_INSN), std::string(k.what) + " executes at vstart 1");
    Model full;
    r.vstart = 0;
    c        = full.execute(r, mem);
    check(!(c.exception && c.cause == CAUSE_ILLEGAL_INSN), std::string(k.what) + " is legal");
  }

  // An illegal vstart reports field 0
  Model     m;
  Request   r = request(opv(0x00, MVV, 2, 4, 1), 32, 0, 8);
  r.vstart    = 3;
  Completion c = m.execute(r, mem);
  check(c.exception && c.cause == CAUSE_ILLEGAL_INSN && c.vstart == 0, "reduction at vstart 3");
}

// ----------------------------------------------------------------------------
// Loads and stores
// ----------------------------------------------------------------------------

void test_memory() {
  const uint64_t base = 0x10000;
  {
    Model        m;
    SparseMemory mem;
    for (unsigned i = 0; i < 64; i++) mem.write(base + 8 * i, 8, 0x1000 + i);
    Request r = request(load(64, 8, 10), 64, 3, 64);
    r.rs1     = base;
    Completion c = m.execute(r, mem);
    check(!c.exception, "vle64 m8 completes");
    check_eq(m.element(8, 64, 0), 0x1000, "vle64 element 0");
    check_eq(m.element(8, 64, 63), 0x1000 + 63, "vle64 element 63");
    r.insn = store(64, 8, 11);
    r.rs1  = base + 0x1000;
    m.execute(r, mem);
    check_eq(mem.read(base + 0x1000 + 8 * 40, 8), 0x1000 + 40, "vse64 element 40");
  }
  {
    // Fault on the second page: elements 0 to 3 load, 4 onward keep old values
    Model        m;
    SparseMemory mem;
    const uint64_t start = 0x20000 - 32;
    for (unsigned i = 0; i < 8; i++) mem.write(start + 8 * i, 8, 0x500 + i);
    mem.fault_page(0x20000, CAUSE_LOAD_PAGE_FAULT, CAUSE_STORE_PAGE_FAULT);
    fill(m, 8, 64, 8, 0xdead, 0);
    Request r = request(load(64, 8, 10), 64, 0, 8, true, true);
    r.rs1     = start;
    Completion c = m.execute(r, mem);
    check(c.exception && c.cause == CAUSE_LOAD_PAGE_FAULT, "vle64 page fault");
    check_eq(c.vstart, 4, "vle64 fault vstart");
    check_eq(m.element(8, 64, 3), 0x503, "loaded below the fault");
    check_eq(m.element(8, 64, 4), 0xdead, "old value at the fault");

    fill(m, 9, 64, 8, 0xbeef, 0);
    r.insn = load_ff(64, 9, 10);
    c      = m.execute(r, mem);
    check(!c.exception && c.vl_trimmed, "vle64ff trims");
    check_eq(c.vl, 4, "vle64ff new vl");
    check_eq(m.element(9, 64, 4), 0xbeef, "vle64ff keeps old past new vl");

    r.rs1 = 0x20000;
    c     = m.execute(r, mem);
    check(c.exception && c.vstart == 0, "vle64ff traps on element 0");

    // Restart from vstart completes once the page is mapped
    mem.clear_faults();
    mem.write(0x20000, 8, 0x504);
    r.insn   = load(64, 8, 10);
    r.rs1    = start;
    r.vstart = 4;
    c        = m.execute(r, mem);
    check(!c.exception, "restart from vstart");
    check_eq(m.element(8, 64, 4), 0x504, "restart loads element 4");
    check_eq(m.element(8, 64, 0), 0x500, "restart keeps element 0");
  }
  {
    // Store faulting at element 2 writes elements 0 and 1 only
    Model        m;
    SparseMemory mem;
    fill(m, 4, 32, 16, 0x11, 0x11);
    mem.fault_page(0x30000, 0, CAUSE_STORE_ACCESS);
    Request r = request(store(32, 4, 10, STRIDED, 11), 32, 0, 4);
    r.rs1     = 0x30000 - 2 * 0x800;
    r.rs2     = 0x800;
    Completion c = m.execute(r, mem);
    check(c.exception && c.cause == CAUSE_STORE_ACCESS && c.vstart == 2, "strided store fault");
    check_eq(mem.read(r.rs1 + 0x800, 4), 0x22, "element 1 stored");
    check_eq(mem.read(0x30000, 4), 0, "element 2 not stored");
  }
  {
    // Indexed load with 16-bit indices and segment load of two fields
    Model        m;
    SparseMemory mem;
    for (unsigned i = 0; i < 16; i++) mem.write(base + 4 * i, 4, 0x100 + i);
    m.set_element(2, 16, 0, 12);
    m.set_element(2, 16, 1, 0);
    m.set_element(2, 16, 2, 60);
    Request r = request(load(16, 4, 10, INDEX_ORD, 2), 32, 0, 3);
    r.rs1     = base;
    m.execute(r, mem);
    check_eq(m.element(4, 32, 0), 0x103, "indexed element 0");
    check_eq(m.element(4, 32, 2), 0x10f, "indexed element 2");

    r = request(load(32, 8, 10, UNIT, 0, true, 2), 32, 0, 3);
    r.rs1 = base;
    m.execute(r, mem);
    check_eq(m.element(8, 32, 1), 0x102, "segment field 0");
    check_eq(m.element(9, 32, 1), 0x103, "segment field 1");
  }
  {
    // Mask load reads ceil(vl / 8) bytes with an agnostic tail
    Model        m;
    SparseMemory mem;
    mem.write(base, 2, 0xa5c3);
    Request r = request(load(8, 0, 10, UNIT, kLumopMask), 32, 0, 9);
    r.rs1     = base;
    m.execute(r, mem);
    check_eq(m.element(0, 8, 0), 0xc3, "vlm byte 0");
    check_eq(m.element(0, 8, 1), 0xa5, "vlm byte 1");
    check_eq(m.element(0, 8, 2), 0xff, "vlm tail agnostic");
  }
}

// ----------------------------------------------------------------------------
// Indexed stores and segment accesses
// ----------------------------------------------------------------------------

// Initial memory contents, a function of the address
uint8_t pattern(uint64_t address) { return uint8_t((address * 0x9e3779b1ull) >> 11); }

uint64_t pattern_value(uint64_t address, unsigned bytes) {
  uint64_t value = 0;
  for (unsigned k = 0; k < bytes; k++) value |= uint64_t(pattern(address + k)) << (8 * k);
  return value;
}

void fill_pattern(SparseMemory &mem, uint64_t start, uint64_t bytes) {
  for (uint64_t address = start; address < start + bytes; address++)
    mem.write8(address, pattern(address));
}

uint64_t low_bits(uint64_t value, unsigned bits) {
  return bits >= 64 ? value : value & ((1ull << bits) - 1);
}

unsigned vlmax_of(unsigned sew, int lmul) {
  return lmul >= 0 ? (kVlen / sew) << lmul : (kVlen / sew) >> -lmul;
}

unsigned group_regs(int emul) { return emul > 0 ? 1u << emul : 1u; }

int log2_of(unsigned value) { return 31 - __builtin_clz(value); }

// Register value of element i of field f, distinct across fields
uint64_t register_value(unsigned field, unsigned i, unsigned bits) {
  return low_bits(0x0102030405060708ull * (i + 1) + 0x1111111111111111ull * field, bits);
}

// Mask in v0 with bit i set where (0x6d >> i % 8) is odd
constexpr uint8_t kMaskByte = 0x6d;

bool mask_active(unsigned i) { return (kMaskByte >> (i % 8)) & 1; }

// Every index EEW against every SEW and LMUL, ordered and unordered, with
// distinct offsets, unmasked from vstart 0 and masked from vstart 1
void test_scatter_widths() {
  const uint64_t base = 0x40000;
  for (unsigned sew = 8; sew <= 64; sew *= 2)
    for (int lmul = -3; lmul <= 3; lmul++)
      for (unsigned ieew = 8; ieew <= 64; ieew *= 2)
        for (unsigned variant = 0; variant < 4; variant++) {
          if (lmul < 0 && sew > (kElen >> -lmul)) continue;
          const bool     ordered = variant & 1;
          const bool     masked  = variant & 2;
          const int      iemul   = lmul + log2_of(ieew) - log2_of(sew);
          const uint32_t insn    = store(ieew, 8, 10, ordered ? INDEX_ORD : INDEX_UNORD, 16, !masked);
          const std::string what = std::string(ordered ? "vsoxei" : "vsuxei") +
                                   std::to_string(ieew) + " at e" + std::to_string(sew) +
                                   " lmul log2 " + std::to_string(lmul) + (masked ? " masked" : "");
          if (iemul < -3 || iemul > 3) {
            check(illegal(request(insn, sew, lmul, 1)), what + ", index EMUL out of range");
            continue;
          }

          // Offsets (5 i + 3) mod vl elements apart are distinct and fit
          // the index width
          const unsigned bytes = sew / 8;
          unsigned       vl    = vlmax_of(sew, lmul);
          if (ieew < 64) vl = std::min<unsigned>(vl, unsigned((1ull << ieew) / bytes));
          auto offset = [&](unsigned i) { return uint64_t((5 * i + 3) % vl) * bytes; };
          Model        m;
          SparseMemory mem;
          fill_pattern(mem, base, uint64_t(vl) * bytes);
          for (unsigned i = 0; i < vl; i++) {
            m.set_element(8, sew, i, register_value(0, i, sew));
            m.set_element(16, ieew, i, offset(i));
          }
          for (unsigned k = 0; k < kVlenb; k++) m.set_byte(0, k, kMaskByte);
          Request r = request(insn, sew, lmul, vl);
          r.rs1     = base;
          r.vstart  = masked ? 1 : 0;
          Completion c = m.execute(r, mem);
          check(!c.exception, what + " completes");
          unsigned wrong = 0;
          for (unsigned i = 0; i < vl; i++) {
            uint64_t address = base + offset(i);
            bool     written = (!masked || mask_active(i)) && i >= r.vstart;
            uint64_t expect  = written ? register_value(0, i, sew) : pattern_value(address, bytes);
            if (mem.read(address, bytes) != expect) wrong++;
          }
          check_eq(wrong, 0, what + ", elements that differ in memory");
        }
}

void test_scatter_cases() {
  const uint64_t base = 0x50000;

  // Offsets are zero-extended, never sign-extended
  {
    Model        m;
    SparseMemory mem;
    m.set_element(8, 64, 0, 0x1111);
    m.set_element(8, 64, 1, 0x2222);
    m.set_element(16, 8, 0, 0xf8);
    m.set_element(16, 8, 1, 0x80);
    Request r = request(store(8, 8, 10, INDEX_UNORD, 16), 64, 0, 2);
    r.rs1     = base;
    m.execute(r, mem);
    check_eq(mem.read(base + 0xf8, 8), 0x1111, "vsuxei8 offset 0xf8 adds 248");
    check_eq(mem.read(base + 0x80, 8), 0x2222, "vsuxei8 offset 0x80 adds 128");
    m.set_element(16, 32, 0, 0xfffffff8u);
    r.insn = store(32, 8, 10, INDEX_ORD, 16);
    r.vl   = 1;
    m.execute(r, mem);
    check_eq(mem.read(base + 0xfffffff8ull, 8), 0x1111, "vsoxei32 offset 0xfffffff8 zero-extended");
    check_eq(mem.read(base - 8, 8), 0, "vsoxei32 offset not sign-extended");
  }

  // Repeated addresses land in element order, and a partial overlap keeps
  // the bytes of the earlier element that the later one does not cover
  for (unsigned ordered = 0; ordered < 2; ordered++) {
    Model        m;
    SparseMemory mem;
    const char  *name = ordered ? "vsoxei16" : "vsuxei16";
    for (unsigned i = 0; i < 8; i++) {
      m.set_element(8, 64, i, register_value(0, i, 64));
      m.set_element(16, 16, i, i < 6 ? 0x40 : 0x44);
    }
    Request r = request(store(16, 8, 10, ordered ? INDEX_ORD : INDEX_UNORD, 16), 64, 0, 8);
    r.rs1     = base;
    m.execute(r, mem);
    check_eq(mem.read(base + 0x40, 4), register_value(0, 5, 32),
             std::string(name) + " repeated address, low word from element 5");
    check_eq(mem.read(base + 0x44, 8), register_value(0, 7, 64),
             std::string(name) + " repeated address, element 7 last");
  }

  // A fault at element 3 writes elements 0 to 2 only. A masked element whose
  // address faults raises nothing.
  {
    Model        m;
    SparseMemory mem;
    const uint64_t bad = 0x60000;
    mem.fault_page(bad, CAUSE_LOAD_PAGE_FAULT, CAUSE_STORE_PAGE_FAULT);
    const uint64_t offsets[8] = {0x100, 0x108, bad - base + 0x10, 0x110, bad - base, 0x118, 0x120, 0x128};
    for (unsigned i = 0; i < 8; i++) {
      m.set_element(8, 64, i, register_value(0, i, 64));
      m.set_element(16, 64, i, offsets[i]);
    }
    m.set_byte(0, 0, 0xfb);  // element 2 inactive
    Request r = request(store(64, 8, 10, INDEX_ORD, 16, false), 64, 0, 8);
    r.rs1     = base;
    Completion c = m.execute(r, mem);
    check(c.exception && c.cause == CAUSE_STORE_PAGE_FAULT, "vsoxei64 fault cause");
    check_eq(c.vstart, 4, "vsoxei64 fault at element 4, masked element 2 skipped");
    check_eq(mem.read(base + 0x110, 8), register_value(0, 3, 64), "vsoxei64 element 3 stored");
    check_eq(mem.read(base + 0x118, 8), 0, "vsoxei64 element 5 not stored");

    r.insn   = store(64, 8, 10, INDEX_UNORD, 16, false);
    r.vstart = 4;
    mem.clear_faults();
    c = m.execute(r, mem);
    check(!c.exception, "vsuxei64 restart at vstart 4");
    check_eq(mem.read(bad, 8), register_value(0, 4, 64), "restart stores element 4");
    check_eq(mem.read(base + 0x128, 8), register_value(0, 7, 64), "restart stores element 7");
    check_eq(mem.read(bad + 0x10, 8), 0, "restart leaves inactive element 2");
  }

  // A poisoned data word yields to an address fault at its element, and a
  // poisoned index word does not
  {
    SparseMemory mem;
    mem.fault_page(0x70000, CAUSE_LOAD_PAGE_FAULT, CAUSE_STORE_PAGE_FAULT);
    Request r = request(store(64, 8, 10), 64, 0, 8);
    r.rs1     = 0x70000 - 24;
    Model m;
    m.inject_fault_element = 3;
    m.inject_fault_cause   = CAUSE_HARDWARE_ERROR;
    m.inject_fault_data    = true;
    Completion c           = m.execute(r, mem);
    check(c.exception && c.cause == CAUSE_STORE_PAGE_FAULT && c.vstart == 3,
          "poisoned data word at a faulting element reports the page fault");
    m.inject_fault_element = 2;
    m.inject_fault_cause   = CAUSE_HARDWARE_ERROR;
    m.inject_fault_data    = true;
    c                      = m.execute(r, mem);
    check(c.exception && c.cause == CAUSE_HARDWARE_ERROR && c.vstart == 2,
          "poisoned data word below the faulting element");
    m.inject_fault_element = 3;
    m.inject_fault_cause   = CAUSE_HARDWARE_ERROR;
    c                      = m.execute(r, mem);
    check(c.exception && c.cause == CAUSE_HARDWARE_ERROR && c.vstart == 3,
          "poisoned address word at a faulting element");
    c = m.execute(r, mem);
    check(c.exception && c.cause == CAUSE_STORE_PAGE_FAULT, "injection lasts one instruction");
  }

  // An uncorrectable load buffer word: the whole destination is written and
  // the load traps at the element, also past element 0 of vle64ff.v
  for (bool first_only : {false, true}) {
    SparseMemory mem;
    for (unsigned i = 0; i < 8; i++) mem.write(0x90000 + 8 * i, 8, register_value(0, i, 64));
    Model m;
    for (unsigned k = 0; k < kVlenb; k++) m.set_byte(8, k, 0xa8);
    Request r = request(first_only ? load_ff(64, 8, 10) : load(64, 8, 10), 64, 0, 8);
    r.rs1     = 0x90000;
    m.inject_fault_element = 5;
    m.inject_fault_cause   = CAUSE_HARDWARE_ERROR;
    m.inject_fault_data    = true;
    Completion  c          = m.execute(r, mem);
    std::string name       = first_only ? "vle64ff.v" : "vle64.v";
    check(c.exception && c.cause == CAUSE_HARDWARE_ERROR && c.vstart == 5 && !c.vl_trimmed,
          name + " with an uncorrectable buffer word traps at element 5");
    unsigned wrong = 0;
    for (unsigned i = 0; i < 8; i++)
      if (m.element(8, 64, i) != register_value(0, i, 64)) wrong++;
    check_eq(wrong, 0, name + " with an uncorrectable buffer word, elements not loaded");
  }

  // The same element as an address-side fault keeps the elements from it,
  // and a restart past the buffer word reports nothing
  {
    SparseMemory mem;
    for (unsigned i = 0; i < 8; i++) mem.write(0x90000 + 8 * i, 8, register_value(0, i, 64));
    Model m;
    for (unsigned k = 0; k < kVlenb; k++) m.set_byte(8, k, 0xa8);
    Request r = request(load(64, 8, 10), 64, 0, 8);
    r.rs1     = 0x90000;
    m.inject_fault_element = 5;
    m.inject_fault_cause   = CAUSE_HARDWARE_ERROR;
    Completion c           = m.execute(r, mem);
    check(c.exception && c.cause == CAUSE_HARDWARE_ERROR && c.vstart == 5,
          "poisoned address word of vle64.v traps at element 5");
    check_eq(m.element(8, 64, 4), register_value(0, 4, 64), "element below the poisoned address");
    check_eq(m.element(8, 64, 5), 0xa8a8a8a8a8a8a8a8ull, "element at the poisoned address kept");
    r.vstart               = 6;
    m.inject_fault_element = 5;
    m.inject_fault_cause   = CAUSE_HARDWARE_ERROR;
    m.inject_fault_data    = true;
    c                      = m.execute(r, mem);
    check(!c.exception, "restart past an uncorrectable buffer word");
    check_eq(m.element(8, 64, 7), register_value(0, 7, 64), "restart loads element 7");
  }
}

// Address of field f of segment i for each addressing mode, the indexed
// forms with the segments in reverse order
struct SegmentShape {
  Mop      mop;
  int64_t  stride;  // strided
  unsigned ieew;    // indexed
};

uint64_t segment_address(const SegmentShape &s, uint64_t base, unsigned nf, unsigned bytes,
                         unsigned i, unsigned f, unsigned vl) {
  if (s.mop == UNIT) return base + uint64_t(i * nf + f) * bytes;
  if (s.mop == STRIDED) return base + uint64_t(int64_t(i) * s.stride) + f * bytes;
  return base + uint64_t(vl - 1 - i) * nf * bytes + f * bytes;
}

// Unit-stride, strided and indexed segment loads and stores of 2 to 8
// fields at every EEW, masked from vstart 1 with either mask policy
void test_segment_forms() {
  const uint64_t base = 0x80000;
  const SegmentShape shapes[] = {{UNIT, 0, 0}, {STRIDED, 0, 0}, {STRIDED, -1, 0},
                                 {INDEX_UNORD, 0, 16}, {INDEX_ORD, 0, 8}};
  for (const SegmentShape &shape : shapes)
    for (unsigned eew = 8; eew <= 64; eew *= 2)
      for (unsigned nf = 2; nf <= 8; nf++)
        for (int lmul = -1; lmul <= 2; lmul++)
          for (unsigned variant = 0; variant < 3; variant++) {
            const bool indexed = shape.mop == INDEX_UNORD || shape.mop == INDEX_ORD;
            // Data EEW is the instruction's, or SEW for indexed forms
            const unsigned sew   = eew;
            const int      emul  = lmul;
            const unsigned regs  = group_regs(emul);
            if (nf * regs > 8) continue;
            if (lmul < 0 && sew > (kElen >> -lmul)) continue;
            const unsigned bytes = eew / 8;
            const int      iemul = lmul + log2_of(shape.ieew ? shape.ieew : eew) - log2_of(sew);
            if (iemul < -3 || iemul > 3) continue;
            const bool     masked = variant > 0;
            const bool     vma    = variant == 2;
            unsigned vl = std::min(vlmax_of(sew, lmul), 24u);
            if (indexed && shape.ieew == 8) vl = std::min(vl, 255u / (nf * bytes));
            SegmentShape s = shape;
            if (s.mop == STRIDED) s.stride = s.stride < 0 ? -int64_t(nf * bytes) - 3 : nf * bytes + 5;

            const unsigned index_eew = indexed ? shape.ieew : eew;
            const unsigned index_reg = 24;
            const Mop      mop       = shape.mop;
            const unsigned rs2_vs2   = indexed ? index_reg : (mop == STRIDED ? 11 : 0);
            const uint32_t load_insn  = load(index_eew, 8, 10, mop, rs2_vs2, !masked, nf);
            const uint32_t store_insn = store(index_eew, 8, 10, mop, rs2_vs2, !masked, nf);
            const std::string what = "nf " + std::to_string(nf) + " e" + std::to_string(eew) +
                                     " lmul log2 " + std::to_string(lmul) + " mop " +
                                     std::to_string(unsigned(mop)) +
                                     (masked ? (vma ? " masked ma" : " masked mu") : "");
            const uint64_t start = s.stride < 0 ? base + 0x4000 : base;

            Model        m;
            SparseMemory mem;
            fill_pattern(mem, start - 0x800, 0x1000);
            for (unsigned k = 0; k < kVlenb; k++) m.set_byte(0, k, kMaskByte);
            for (unsigned reg = 8; reg < 8 + nf * regs; reg++)
              for (unsigned k = 0; k < kVlenb; k++) m.set_byte(reg, k, uint8_t(0xa0 + reg));
            if (indexed)
              for (unsigned i = 0; i < vl; i++)
                m.set_element(index_reg, shape.ieew, i, uint64_t(vl - 1 - i) * nf * bytes);

            // Load: active segments from memory, inactive ones kept or ones,
            // the tail kept under tu
            Request r = request(load_insn, sew, lmul, vl, false, vma);
            r.rs1     = start;
            r.rs2     = uint64_t(s.stride);
            r.vstart  = masked ? 1 : 0;
            Completion c = m.execute(r, mem);
            check(!c.exception, what + " load completes");
            unsigned wrong = 0;
            for (unsigned f = 0; f < nf; f++)
              for (unsigned i = 0; i < regs * kVlen / eew; i++) {
                uint64_t kept = low_bits(0x0101010101010101ull * (0xa0 + 8 + f * regs + (i * bytes) / kVlenb), eew);
                uint64_t expect;
                if (i < r.vstart || i >= vl) expect = kept;
                else if (masked && !mask_active(i)) expect = vma ? low_bits(~0ull, eew) : kept;
                else expect = pattern_value(segment_address(s, start, nf, bytes, i, f, vl), bytes);
                if (m.element(8 + f * regs, eew, i) != expect) wrong++;
              }
            check_eq(wrong, 0, what + " load, register elements that differ");

            // Store the loaded fields back to a clean copy of memory
            SparseMemory out;
            fill_pattern(out, start - 0x800, 0x1000);
            for (unsigned f = 0; f < nf; f++)
              for (unsigned i = 0; i < vl; i++) m.set_element(8 + f * regs, eew, i, register_value(f, i, eew));
            r.insn = store_insn;
            c      = m.execute(r, out);
            check(!c.exception, what + " store completes");
            wrong = 0;
            for (unsigned f = 0; f < nf; f++)
              for (unsigned i = 0; i < vl; i++) {
                uint64_t address = segment_address(s, start, nf, bytes, i, f, vl);
                bool     written = i >= r.vstart && (!masked || mask_active(i));
                uint64_t expect = written ? register_value(f, i, eew) : pattern_value(address, bytes);
                if (out.read(address, bytes) != expect) wrong++;
              }
            check_eq(wrong, 0, what + " store, memory elements that differ");
          }
}

// A fault in the last field of segment 5 keeps every field of segment 5 and
// above, in the registers or in memory. Fault-only-first trims vl to 5 and
// traps only when segment 0 faults.
void test_segment_traps() {
  const uint64_t page   = 0x90000;
  const unsigned bytes  = 2;
  const unsigned vl     = 16;
  const unsigned faulty = 5;
  const Mop      modes[] = {UNIT, STRIDED, INDEX_ORD};
  for (Mop mop : modes)
    for (unsigned nf = 2; nf <= 8; nf++)
      for (unsigned first_only = 0; first_only < 2; first_only++) {
        if (first_only && mop != UNIT) continue;
        const unsigned size   = nf * bytes;
        const uint64_t stride = mop == UNIT ? size : size + 6;
        const uint64_t start  = page - (faulty * stride + (nf - 1) * bytes);
        const std::string what = std::string(first_only ? "ff " : "") + "nf " + std::to_string(nf) +
                                 " mop " + std::to_string(unsigned(mop));
        const unsigned rs2_vs2 = mop == INDEX_ORD ? 24 : mop == STRIDED ? 11 : first_only ? kLumopFirst : 0;
        uint32_t insn = load(mop == INDEX_ORD ? 64 : 16, 8, 10, mop, rs2_vs2, true, nf);

        Model        m;
        SparseMemory mem;
        fill_pattern(mem, start - 0x1000, 0x3000);
        mem.fault_page(page, CAUSE_LOAD_PAGE_FAULT, CAUSE_STORE_PAGE_FAULT);
        for (unsigned reg = 8; reg < 8 + nf; reg++)
          for (unsigned k = 0; k < kVlenb; k++) m.set_byte(reg, k, uint8_t(0xa0 + reg));
        for (unsigned i = 0; i < vl; i++) m.set_element(24, 64, i, i * stride);
        Request r = request(insn, 16, 0, vl, true, true);
        r.rs1     = start;
        r.rs2     = stride;
        Completion c = m.execute(r, mem);
        if (first_only) {
          check(!c.exception && c.vl_trimmed && c.vl == faulty, what + " trims vl to the faulting segment");
        } else {
          check(c.exception && c.cause == CAUSE_LOAD_PAGE_FAULT && c.vstart == faulty,
                what + " traps at the faulting segment");
        }
        unsigned wrong = 0;
        for (unsigned f = 0; f < nf; f++)
          for (unsigned i = 0; i < kVlen / 16; i++) {
            uint64_t expect = i < faulty ? pattern_value(start + i * stride + f * bytes, bytes)
                                         : 0x0101u * (0xa0 + 8 + f);
            if (m.element(8 + f, 16, i) != expect) wrong++;
          }
        check_eq(wrong, 0, what + " load, register elements that differ");

        if (first_only) {
          // Segment 0 with its last field on the faulting page traps
          for (unsigned k = 0; k < kVlenb; k++) m.set_byte(8, k, 0xa8);
          r.rs1 = page - (nf - 1) * bytes;
          c     = m.execute(r, mem);
          check(c.exception && c.cause == CAUSE_LOAD_PAGE_FAULT && c.vstart == 0,
                what + " traps when segment 0 faults");
          check_eq(m.element(8, 16, 0), 0x0101u * 0xa8, what + " keeps field 0 of segment 0");

          // A hardware error traps at any segment
          r.rs1                  = start;
          m.inject_fault_element = 2;
          m.inject_fault_cause   = CAUSE_HARDWARE_ERROR;
          c                      = m.execute(r, mem);
          check(c.exception && c.cause == CAUSE_HARDWARE_ERROR && c.vstart == 2,
                what + " hardware error at segment 2 traps");
          continue;
        }

        // Store: segments below 5 reach memory, nothing of segment 5 does
        for (unsigned f = 0; f < nf; f++)
          for (unsigned i = 0; i < vl; i++) m.set_element(8 + f, 16, i, register_value(f, i, 16));
        r.insn = store(mop == INDEX_ORD ? 64 : 16, 8, 10, mop, rs2_vs2, true, nf);
        c      = m.execute(r, mem);
        check(c.exception && c.cause == CAUSE_STORE_PAGE_FAULT && c.vstart == faulty,
              what + " store traps at the faulting segment");
        wrong = 0;
        for (unsigned f = 0; f < nf; f++)
          for (unsigned i = 0; i <= faulty; i++) {
            uint64_t address = start + i * stride + f * bytes;
            if (address >= page) continue;
            uint64_t expect = i < faulty ? register_value(f, i, 16) : pattern_value(address, bytes);
            if (mem.read(address, bytes) != expect) wrong++;
          }
        check_eq(wrong, 0, what + " store, memory elements that differ");

        // The restart from vstart 5 stores the rest
        mem.clear_faults();
        r.vstart = faulty;
        c        = m.execute(r, mem);
        check(!c.exception, what + " store restarts");
        check_eq(mem.read(start + (vl - 1) * stride + (nf - 1) * bytes, bytes),
                 register_value(nf - 1, vl - 1, 16), what + " restart stores the last field");
      }
}

// ----------------------------------------------------------------------------
// Floating point
// ----------------------------------------------------------------------------

void test_fp() {
  SparseMemory mem;
  {
    // 1.5 x 2.0 + 0.25 = 3.25
    Model m;
    m.set_element(1, 64, 0, 0x3ff8000000000000ull);
    m.set_element(2, 64, 0, 0x4000000000000000ull);
    m.set_element(3, 64, 0, 0x3fd0000000000000ull);
    Completion c = m.execute(request(opv(0x2c, FVV, 3, 2, 1), 64, 0, 1), mem);
    check_eq(m.element(3, 64, 0), 0x400a000000000000ull, "vfmacc FP64");
    check_eq(c.fflags, 0, "vfmacc exact");
  }
  {
    // 1 + 2^-24 in FP32 is a tie that rounds to even, RUP rounds up
    Model m;
    m.set_element(2, 32, 0, 0x3f800000);
    Request r = request(opv(0x00, FVF, 3, 2, 1), 32, 0, 1);
    r.rs1     = 0xffffffff33800000ull;
    Completion c = m.execute(r, mem);
    check_eq(m.element(3, 32, 0), 0x3f800000, "vfadd.vf tie to even");
    check_eq(c.fflags, FF_NX, "vfadd.vf inexact");
    r.frm = RM_RUP;
    m.execute(r, mem);
    check_eq(m.element(3, 32, 0), 0x3f800001, "vfadd.vf round up");
    r.rs1 = 0x0000000033800000ull;
    m.execute(r, mem);
    check_eq(m.element(3, 32, 0), kCanonicalNan32, "unboxed scalar reads as NaN");
  }
  {
    Model m;
    m.set_element(2, 64, 0, 0x7ff0000000000000ull);
    m.set_element(1, 64, 0, 0);
    Completion c = m.execute(request(opv(0x24, FVV, 3, 2, 1), 64, 0, 1), mem);
    check_eq(m.element(3, 64, 0), kCanonicalNan64, "inf x 0");
    check_eq(c.fflags, FF_NV, "inf x 0 invalid");
    m.set_element(2, 64, 0, 0x7fefffffffffffffull);
    m.set_element(1, 64, 0, 0x4000000000000000ull);
    c = m.execute(request(opv(0x24, FVV, 3, 2, 1), 64, 0, 1), mem);
    check_eq(m.element(3, 64, 0), 0x7ff0000000000000ull, "overflow to inf");
    check_eq(c.fflags, FF_OF | FF_NX, "overflow flags");
  }
  {
    // vfwmacc: 3.0f x 0.5f + 1.0 = 2.5
    Model m;
    m.set_element(2, 32, 0, 0x40400000);
    m.set_element(1, 32, 0, 0x3f000000);
    m.set_element(4, 64, 0, 0x3ff0000000000000ull);
    m.execute(request(opv(0x3c, FVV, 4, 2, 1), 32, 0, 1), mem);
    check_eq(m.element(4, 64, 0), 0x4004000000000000ull, "vfwmacc");
  }
  {
    Model m;
    m.set_element(2, 32, 0, 0x3f800000);
    m.set_element(1, 32, 0, 0x7f800001);
    Completion c = m.execute(request(opv(0x18, FVV, 5, 2, 1), 32, 0, 1), mem);
    check_eq(m.element(5, 8, 0) & 1, 0, "vmfeq with sNaN");
    check_eq(c.fflags, FF_NV, "vmfeq sNaN invalid");
    c = m.execute(request(opv(0x04, FVV, 6, 2, 1), 32, 0, 1), mem);
    check_eq(m.element(6, 32, 0), 0x3f800000, "vfmin ignores NaN");
  }
}

void test_fp_more() {
  SparseMemory mem;
  {
    Model m;
    m.set_element(2, 64, 0, 0x3ff0000000000000ull);
    m.set_element(1, 64, 0, 0x4010000000000000ull);
    m.set_element(2, 64, 1, 0x3ff0000000000000ull);
    m.set_element(1, 64, 1, 0);
    Completion c = m.execute(request(opv(0x20, FVV, 3, 2, 1), 64, 0, 2), mem);
    check_eq(m.element(3, 64, 0), 0x3fd0000000000000ull, "vfdiv 1 / 4");
    check_eq(m.element(3, 64, 1), 0x7ff0000000000000ull, "vfdiv 1 / 0");
    check_eq(c.fflags, FF_DZ, "vfdiv by zero flag");
  }
  {
    Model m;
    m.set_element(2, 64, 0, 0x4010000000000000ull);
    m.set_element(2, 64, 1, 0xbff0000000000000ull);
    Completion c = m.execute(request(opv(0x13, FVV, 3, 2, 0x00), 64, 0, 2), mem);
    check_eq(m.element(3, 64, 0), 0x4000000000000000ull, "vfsqrt 4");
    check_eq(m.element(3, 64, 1), kCanonicalNan64, "vfsqrt -1");
    check_eq(c.fflags, FF_NV, "vfsqrt -1 invalid");
  }
  {
    // NaN saturates to the largest positive value, -inf to the most negative
    Model m;
    m.set_element(2, 32, 0, 0x7fc00000);
    m.set_element(2, 32, 1, 0xff800000);
    m.set_element(2, 32, 2, 0x40200000);
    Completion c = m.execute(request(opv(0x12, FVV, 3, 2, 0x01), 32, 0, 3), mem);
    check_eq(m.element(3, 32, 0), 0x7fffffff, "vfcvt.x.f NaN");
    check_eq(m.element(3, 32, 1), 0x80000000, "vfcvt.x.f -inf");
    check_eq(m.element(3, 32, 2), 2, "vfcvt.x.f 2.5 ties to even");
    check_eq(c.fflags, FF_NV | FF_NX, "vfcvt.x.f flags");
    m.set_element(2, 32, 0, 0xbf800000);
    c = m.execute(request(opv(0x12, FVV, 3, 2, 0x00), 32, 0, 1), mem);
    check_eq(m.element(3, 32, 0), 0, "vfcvt.xu.f -1");
    check_eq(c.fflags, FF_NV, "vfcvt.xu.f -1 invalid");
  }
  {
    Model m;
    m.set_element(2, 16, 0, 0xfffe);
    m.execute(request(opv(0x12, FVV, 4, 2, 0x0b), 16, 0, 1), mem);
    check_eq(m.element(4, 32, 0), 0xc0000000, "vfwcvt.f.x -2");
    m.set_element(6, 64, 0, 0x3ff0000004000000ull);
    Completion c = m.execute(request(opv(0x12, FVV, 8, 6, 0x15), 32, 0, 1), mem);
    check_eq(m.element(8, 32, 0), 0x3f800001, "vfncvt.rod sets the odd bit");
    check_eq(c.fflags, FF_NX, "vfncvt.rod inexact");
  }
  {
    Model m;
    m.set_element(1, 64, 0, 0x3ff0000000000000ull);
    m.set_element(2, 64, 0, 0x4000000000000000ull);
    m.set_element(2, 64, 1, 0x4008000000000000ull);
    m.execute(request(opv(0x03, FVV, 3, 2, 1), 64, 0, 2), mem);
    check_eq(m.element(3, 64, 0), 0x4018000000000000ull, "vfredosum 1 + 2 + 3");
    m.set_element(1, 64, 0, 0);
    m.set_element(2, 64, 0, 0x8000000000000000ull);
    m.execute(request(opv(0x05, FVV, 3, 2, 1), 64, 0, 1), mem);
    check_eq(m.element(3, 64, 0), 0x8000000000000000ull, "vfredmin picks -0");
  }
  {
    // Examples given with the estimate instructions in the V specification
    Model m;
    m.set_element(2, 32, 0, 0x00718abc);
    m.set_element(2, 32, 1, 0x7f765432);
    m.execute(request(opv(0x13, FVV, 3, 2, 0x05), 32, 0, 2), mem);
    check_eq(m.element(3, 32, 0), 0x7e900000, "vfrec7 subnormal input");
    check_eq(m.element(3, 32, 1), 0x00214000, "vfrec7 subnormal output");
    m.execute(request(opv(0x13, FVV, 3, 2, 0x04), 32, 0, 2), mem);
    check_eq(m.element(3, 32, 0), 0x5f080000, "vfrsqrt7 subnormal input");
    check_eq(m.element(3, 32, 1), 0x1f820000, "vfrsqrt7 large input");
  }
}

// ----------------------------------------------------------------------------
// FP reductions
// ----------------------------------------------------------------------------

constexpr uint64_t kOne64      = 0x3ff0000000000000ull;
constexpr uint64_t kTwo64      = 0x4000000000000000ull;
constexpr uint64_t kTwo53      = 0x4340000000000000ull;
constexpr uint64_t kMinusTwo53 = 0xc340000000000000ull;
constexpr uint64_t kSnan64     = 0x7ff0000000000001ull;
constexpr uint64_t kQnan64     = 0x7ff8000000000123ull;
constexpr uint64_t kOne32      = 0x3f800000ull;
constexpr uint64_t kTwo24      = 0x4b800000ull;
constexpr uint64_t kMinusTwo24 = 0xcb800000ull;

Completion reduce(Model &m, unsigned f6, unsigned sew, int lmul, uint64_t vl, unsigned rm = RM_RNE,
                  bool vm = true) {
  SparseMemory mem;
  Request      r = request(opv(f6, FVV, 1, 8, 2, vm), sew, lmul, vl);
  r.frm          = rm;
  return m.execute(r, mem);
}

void test_fp_reductions() {
  {
    // 1 + 2^53 + 1 - 2^53: in element order both small terms round away
    Model m;
    m.set_element(2, 64, 0, kOne64);
    m.set_element(8, 64, 0, kTwo53);
    m.set_element(8, 64, 1, kOne64);
    m.set_element(8, 64, 2, kMinusTwo53);
    Completion c = reduce(m, 0x03, 64, 0, 3);
    check_eq(m.element(1, 64, 0), 0, "vfredosum rounds in element order");
    check_eq(c.fflags, FF_NX, "vfredosum inexact");

    // Words 0 and 2 meet in the lane fold before word 1, so the sum is exact
    c = reduce(m, 0x01, 64, 0, 3);
    check_eq(m.element(1, 64, 0), kTwo64, "vfredusum folds lanes 0 and 2 first");
    check_eq(c.fflags, 0, "vfredusum exact");
  }
  {
    // Elements 0 and 16 share slot 0 word 0, element 4 is slot 1 word 0
    Model m;
    for (unsigned i = 0; i < 32; i++) m.set_element(8, 64, i, 0);
    m.set_element(2, 64, 0, 0);
    m.set_element(8, 64, 0, kTwo53);
    m.set_element(8, 64, 16, kMinusTwo53);
    m.set_element(8, 64, 4, kOne64);
    Completion c = reduce(m, 0x01, 64, 2, 32);
    check_eq(m.element(1, 64, 0), kOne64, "vfredusum slot of beat 4 is slot 0");
    check_eq(c.fflags, 0, "vfredusum slot sum exact");
  }
  {
    // FP32: words 0 and 4 (lanes 0 and 2) meet first, then words 0 and 2
    Model m;
    for (unsigned i = 0; i < 8; i++) m.set_element(8, 32, i, 0);
    m.set_element(2, 32, 0, 0);
    m.set_element(8, 32, 0, kTwo24);
    m.set_element(8, 32, 4, kMinusTwo24);
    m.set_element(8, 32, 1, kOne32);
    m.set_element(8, 32, 2, kOne32);
    Completion c = reduce(m, 0x01, 32, 0, 8);
    check_eq(m.element(1, 32, 0), 0x40000000, "vfredusum FP32 word fold");
    check_eq(c.fflags, 0, "vfredusum FP32 exact");
    c = reduce(m, 0x03, 32, 0, 8);
    check_eq(m.element(1, 32, 0), 0, "vfredosum FP32 in element order");
    check_eq(c.fflags, FF_NX, "vfredosum FP32 inexact");
  }
  {
    // Widening: elements 0 and 4 are word 0 of slots 0 and 1
    Model m;
    for (unsigned i = 0; i < 8; i++) m.set_element(8, 32, i, 0);
    m.set_element(2, 64, 0, kOne64);
    m.set_element(8, 32, 0, 0x5d800000);  // 2^60
    m.set_element(8, 32, 4, 0xdd800000);  // -2^60
    m.set_element(8, 32, 1, kOne32);
    Completion c = reduce(m, 0x31, 32, 0, 5);
    check_eq(m.element(1, 64, 0), kTwo64, "vfwredusum slots of the halves");
    check_eq(c.fflags, 0, "vfwredusum exact");
    c = reduce(m, 0x33, 32, 0, 5);
    check_eq(m.element(1, 64, 0), 0, "vfwredosum in element order");
    check_eq(c.fflags, FF_NX, "vfwredosum inexact");

    // A signalling FP32 NaN converts to the canonical FP64 NaN with NV
    m.set_element(8, 32, 2, 0x7f800001);
    c = reduce(m, 0x33, 32, 0, 5);
    check_eq(m.element(1, 64, 0), kCanonicalNan64, "vfwredosum sNaN element");
    check_eq(c.fflags, FF_NV | FF_NX, "vfwredosum sNaN invalid");
    c = reduce(m, 0x31, 32, 0, 5);
    check_eq(m.element(1, 64, 0), kCanonicalNan64, "vfwredusum sNaN element");
    check_eq(c.fflags, FF_NV, "vfwredusum sNaN invalid");

    // FP32 2^-149 widens exactly to a normal FP64
    m.set_element(8, 32, 0, 1);
    m.set_element(2, 64, 0, 0);
    c = reduce(m, 0x33, 32, 0, 1);
    check_eq(m.element(1, 64, 0), 0x36a0000000000000ull, "vfwredosum widens a subnormal exactly");
    check_eq(c.fflags, 0, "vfwredosum subnormal exact");
  }
  {
    // Every FP reduction executes
    for (unsigned f6 : {0x01u, 0x03u, 0x05u, 0x07u, 0x31u, 0x33u}) {
      Model      m;
      Completion c = reduce(m, f6, 32, 0, 4);
      check(!c.exception && c.modeled, "FP reduction funct6 " + std::to_string(f6) + " executes");
    }
  }
  {
    // No active element: vs1[0] copied as it is, without flags
    const unsigned ops[] = {0x01, 0x03, 0x05, 0x07};
    for (unsigned f6 : ops) {
      Model m;
      m.set_element(0, 64, 0, 0);
      m.set_element(2, 64, 0, kSnan64);
      m.set_element(8, 64, 0, kOne64);
      Completion c = reduce(m, f6, 64, 0, 4, RM_RNE, false);
      check_eq(m.element(1, 64, 0), kSnan64, "no active element keeps vs1[0], funct6 " + std::to_string(f6));
      check_eq(c.fflags, 0, "no active element raises no flag, funct6 " + std::to_string(f6));
    }
    for (unsigned f6 : {0x31u, 0x33u}) {
      Model m;
      m.set_element(0, 64, 0, 0);
      m.set_element(2, 64, 0, kQnan64);
      m.set_element(8, 32, 0, 0x7f800001);
      Completion c = reduce(m, f6, 32, 0, 4, RM_RNE, false);
      check_eq(m.element(1, 64, 0), kQnan64, "widening with no active element keeps vs1[0]");
      check_eq(c.fflags, 0, "widening with no active element raises no flag");
    }
  }
  {
    // Masked: element 1 is off and never added
    Model m;
    m.set_element(0, 8, 0, 0x05);
    m.set_element(2, 64, 0, kOne64);
    m.set_element(8, 64, 0, kOne64);
    m.set_element(8, 64, 1, kSnan64);
    m.set_element(8, 64, 2, kOne64);
    Completion c = reduce(m, 0x03, 64, 0, 3, RM_RNE, false);
    check_eq(m.element(1, 64, 0), 0x4008000000000000ull, "masked vfredosum skips element 1");
    check_eq(c.fflags, 0, "masked-off sNaN raises no flag");
    c = reduce(m, 0x01, 64, 0, 3, RM_RNE, false);
    check_eq(m.element(1, 64, 0), 0x4008000000000000ull, "masked vfredusum skips element 1");
    check_eq(c.fflags, 0, "masked-off sNaN raises no flag in the fold");
  }
  {
    // Minimum and maximum: NaNs lose, -0 below +0, sNaN raises NV
    Model m;
    m.set_element(8, 64, 0, kQnan64);
    m.set_element(8, 64, 1, 0x8000000000000000ull);
    m.set_element(8, 64, 2, 0);
    m.set_element(8, 64, 3, kSnan64);
    m.set_element(2, 64, 0, 0x7ff0000000000000ull);
    Completion c = reduce(m, 0x05, 64, 0, 4);
    check_eq(m.element(1, 64, 0), 0x8000000000000000ull, "vfredmin -0");
    check_eq(c.fflags, FF_NV, "vfredmin sNaN invalid");
    m.set_element(2, 64, 0, 0xfff0000000000000ull);
    c = reduce(m, 0x07, 64, 0, 4);
    check_eq(m.element(1, 64, 0), 0, "vfredmax +0");
    check_eq(c.fflags, FF_NV, "vfredmax sNaN invalid");
    m.set_element(8, 64, 1, kQnan64);
    m.set_element(8, 64, 2, kQnan64);
    m.set_element(8, 64, 3, kQnan64);
    m.set_element(2, 64, 0, kQnan64);
    c = reduce(m, 0x07, 64, 0, 4);
    check_eq(m.element(1, 64, 0), kCanonicalNan64, "vfredmax of NaNs is the canonical NaN");
    check_eq(c.fflags, 0, "vfredmax of quiet NaNs raises no flag");
  }
  {
    // Signed zeros: the sum of -0 terms is -0, +0 and -0 give +0 except in RDN
    Model m;
    for (unsigned i = 0; i < 4; i++) m.set_element(8, 64, i, 0x8000000000000000ull);
    m.set_element(2, 64, 0, 0x8000000000000000ull);
    reduce(m, 0x01, 64, 0, 4);
    check_eq(m.element(1, 64, 0), 0x8000000000000000ull, "vfredusum of -0 terms");
    m.set_element(8, 64, 2, 0);
    reduce(m, 0x01, 64, 0, 4);
    check_eq(m.element(1, 64, 0), 0, "vfredusum of mixed zeros in RNE");
    reduce(m, 0x01, 64, 0, 4, RM_RDN);
    check_eq(m.element(1, 64, 0), 0x8000000000000000ull, "vfredusum of mixed zeros in RDN");
  }

  // Random vectors: the fold against an element-order fold where the order
  // cannot matter (minimum, maximum and sums of small integers)
  uint64_t state = 0x9e3779b97f4a7c15ull;
  auto     next  = [&]() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  };
  const uint64_t specials64[] = {0, 0x8000000000000000ull, 0x7ff0000000000000ull,
                                 0xfff0000000000000ull, kQnan64, kSnan64, kCanonicalNan64, 1,
                                 0x800fffffffffffffull, 0x0010000000000000ull, kOne64,
                                 0xc000000000000000ull, 0x7fefffffffffffffull};
  const uint64_t specials32[] = {0, 0x80000000, 0x7f800000, 0xff800000, 0x7fc00001, 0x7f800001,
                                 1, 0x807fffff, 0x00800000, kOne32, 0xc0000000, 0x7f7fffff};
  unsigned mismatches = 0;
  for (unsigned round = 0; round < 4000; round++) {
    const bool     f32    = round & 1;
    const FpFormat fmt    = f32 ? FpFormat::F32 : FpFormat::F64;
    const unsigned count  = unsigned(next() % (f32 ? 129 : 65));
    const bool     sums   = (round >> 1) & 1;
    const unsigned rm     = unsigned(next() % 5);
    std::vector<uint64_t> elements(count);
    std::vector<bool>     active(count);
    for (unsigned i = 0; i < count; i++) {
      active[i] = next() % 4 != 0;
      if (sums) {
        int64_t value = int64_t(next() % 2001) - 1000;
        unsigned flags = 0;
        elements[i] = fp_from_int(fmt, uint64_t(value), 64, true, RM_RNE, flags);
      } else if (next() % 2) {
        elements[i] = f32 ? specials32[next() % 12] : specials64[next() % 13];
      } else {
        elements[i] = next() & (f32 ? 0xffffffffull : ~0ull);
      }
    }
    const uint64_t scalar = sums ? 0 : (f32 ? specials32[next() % 12] : specials64[next() % 13]);
    for (FpReduceOp op : {FpReduceOp::Sum, FpReduceOp::Min, FpReduceOp::Max}) {
      if ((op == FpReduceOp::Sum) != sums) continue;
      unsigned tree_flags = 0;
      unsigned line_flags = 0;
      uint64_t tree = fp_reduce_tree(fmt, op, scalar, elements, active, rm, tree_flags);
      uint64_t line = scalar;
      bool     any  = false;
      for (unsigned i = 0; i < count; i++) {
        if (!active[i]) continue;
        any = true;
        if (op == FpReduceOp::Sum) line = fp_add(fmt, line, elements[i], rm, line_flags);
        if (op == FpReduceOp::Min) line = fp_min(fmt, line, elements[i], line_flags);
        if (op == FpReduceOp::Max) line = fp_max(fmt, line, elements[i], line_flags);
      }
      // An exact zero sum takes its sign from the rounding mode in any order
      if (op == FpReduceOp::Sum && any && (line & ~(f32 ? 0x80000000ull : 0x8000000000000000ull)) == 0)
        line = rm == RM_RDN ? (f32 ? 0x80000000ull : 0x8000000000000000ull) : 0;
      if (tree != line || tree_flags != line_flags) mismatches++;
    }
  }
  check_eq(mismatches, 0, "fold against element order where the order cannot matter");
}
}  // namespace

int main() {
  test_integer();
  test_illegal();
  test_forms_execute();
  test_memory();
  test_scatter_widths();
  test_scatter_cases();
  test_segment_forms();
  test_segment_traps();
  test_fp();
  test_fp_more();
  test_fp_reductions();
  std::printf("model self-test: %d checks, %d failed\n", g_checks, g_failures);
  return (g_failures || !g_checks) ? 1 : 0;
}

// ============================================================================
// ncv_decode.cpp
// Decode and legality of vector instructions
// ============================================================================

#include "ncv_model.h"

namespace ncv {
namespace {

// ----------------------------------------------------------------------------
// Encoding constants
// ----------------------------------------------------------------------------

constexpr unsigned kOpcodeLoadFp  = 0x07;
constexpr unsigned kOpcodeStoreFp = 0x27;
constexpr unsigned kOpcodeOpV     = 0x57;

enum Funct3 : unsigned {
  OPIVV = 0,
  OPFVV = 1,
  OPMVV = 2,
  OPIVI = 3,
  OPIVX = 4,
  OPFVF = 5,
  OPMVX = 6,
  OPCFG = 7,
};

const char *const kOpiNames[64] = {
    "vadd",    "",       "vsub",    "vrsub",   "vminu",   "vmin",    "vmaxu",   "vmax",
    "",        "vand",   "vor",     "vxor",    "vrgather", "",       "vslideup", "vslidedown",
    "vadc",    "vmadc",  "vsbc",    "vmsbc",   "",        "",        "",        "vmerge",
    "vmseq",   "vmsne",  "vmsltu",  "vmslt",   "vmsleu",  "vmsle",   "vmsgtu",  "vmsgt",
    "vsaddu",  "vsadd",  "vssubu",  "vssub",   "",        "vsll",    "",        "vsmul",
    "vsrl",    "vsra",   "vssrl",   "vssra",   "vnsrl",   "vnsra",   "vnclipu", "vnclip",
    "vwredsumu", "vwredsum", "",    "",        "",        "",        "",        "",
    "",        "",       "",        "",        "",        "",        "",        "",
};

const char *const kOpmNames[64] = {
    "vredsum", "vredand", "vredor",  "vredxor", "vredminu", "vredmin", "vredmaxu", "vredmax",
    "vaaddu",  "vaadd",   "vasubu",  "vasub",   "",         "",        "vslide1up", "vslide1down",
    "wxunary0", "",       "xunary0", "",        "munary0",  "",        "",        "vcompress",
    "vmandn",  "vmand",   "vmor",    "vmxor",   "vmorn",    "vmnand",  "vmnor",   "vmxnor",
    "vdivu",   "vdiv",    "vremu",   "vrem",    "vmulhu",   "vmul",    "vmulhsu", "vmulh",
    "",        "vmadd",   "",        "vnmsub",  "",         "vmacc",   "",        "vnmsac",
    "vwaddu",  "vwadd",   "vwsubu",  "vwsub",   "vwaddu.w", "vwadd.w", "vwsubu.w", "vwsub.w",
    "vwmulu",  "",        "vwmulsu", "vwmul",   "vwmaccu",  "vwmacc",  "vwmaccus", "vwmaccsu",
};

const char *const kOpfNames[64] = {
    "vfadd",   "vfredusum", "vfsub",  "vfredosum", "vfmin",   "vfredmin", "vfmax",   "vfredmax",
    "vfsgnj",  "vfsgnjn",   "vfsgnjx", "",         "",        "",         "vfslide1up", "vfslide1down",
    "wfunary0", "",         "funary0", "funary1",  "",        "",         "",        "vfmerge",
    "vmfeq",   "vmfle",     "",       "vmflt",     "vmfne",   "vmfgt",    "",        "vmfge",
    "vfdiv",   "vfrdiv",    "",       "",          "vfmul",   "",         "",        "vfrsub",
    "vfmadd",  "vfnmadd",   "vfmsub", "vfnmsub",   "vfmacc",  "vfnmacc",  "vfmsac",  "vfnmsac",
    "vfwadd",  "vfwredusum", "vfwsub", "vfwredosum", "vfwadd.w", "",      "vfwsub.w", "",
    "vfwmul",  "",          "",       "",          "vfwmacc", "vfwnmacc", "vfwmsac", "vfwnmsac",
};

// Operand forms allowed per funct6: bit 0 vector-vector, bit 1 scalar, bit 2 immediate
constexpr unsigned V = 1, X = 2, I = 4;

const unsigned kOpiForms[64] = {
    V | X | I, 0, V | X, X | I, V | X, V | X, V | X, V | X,
    0, V | X | I, V | X | I, V | X | I, V | X | I, 0, V | X | I, X | I,
    V | X | I, V | X | I, V | X, V | X, 0, 0, 0, V | X | I,
    V | X | I, V | X | I, V | X, V | X, V | X | I, V | X | I, X | I, X | I,
    V | X | I, V | X | I, V | X, V | X, 0, V | X | I, 0, V | X | I,
    V | X | I, V | X | I, V | X | I, V | X | I, V | X | I, V | X | I, V | X | I, V | X | I,
    V, V, 0, 0, 0, 0, 0, 0,
    0, 0, 0, 0, 0, 0, 0, 0,
};

const unsigned kOpmForms[64] = {
    V, V, V, V, V, V, V, V,
    V | X, V | X, V | X, V | X, 0, 0, X, X,
    V | X, 0, V, 0, V, 0, 0, V,
    V, V, V, V, V, V, V, V,
    V | X, V | X, V | X, V | X, V | X, V | X, V | X, V | X,
    0, V | X, 0, V | X, 0, V | X, 0, V | X,
    V | X, V | X, V | X, V | X, V | X, V | X, V | X, V | X,
    V | X, 0, V | X, V | X, V | X, V | X, X, V | X,
};

const unsigned kOpfForms[64] = {
    V | X, V, V | X, V, V | X, V, V | X, V,
    V | X, V | X, V | X, 0, 0, 0, X, X,
    V | X, 0, V, V, 0, 0, 0, X,
    V | X, V | X, 0, V | X, V | X, X, 0, X,
    V | X, X, 0, 0, V | X, 0, 0, X,
    V | X, V | X, V | X, V | X, V | X, V | X, V | X, V | X,
    V | X, V, V | X, V, V | X, 0, V | X, 0,
    V | X, 0, 0, 0, V | X, V | X, V | X, V | X,
};

unsigned regs_of(int emul) { return emul > 0 ? 1u << emul : 1u; }

int log2_of(unsigned value) { return 31 - __builtin_clz(value); }

// ----------------------------------------------------------------------------
// Decoder
// ----------------------------------------------------------------------------

class Decoder {
 public:
  Decoder(uint32_t insn, const Vtype &vtype) : vtype_(vtype) {
    d_.insn   = insn;
    d_.vd     = (insn >> 7) & 31;
    d_.funct3 = (insn >> 12) & 7;
    d_.vs1    = (insn >> 15) & 31;
    d_.vs2    = (insn >> 20) & 31;
    d_.vm     = (insn >> 25) & 1;
    d_.funct6 = insn >> 26;
  }

  Decoded run() {
    unsigned opcode = d_.insn & 0x7f;
    bool     ok     = false;
    if (opcode == kOpcodeOpV) {
      ok = decode_arith();
    } else if (opcode == kOpcodeLoadFp || opcode == kOpcodeStoreFp) {
      ok = decode_memory(opcode == kOpcodeStoreFp);
    } else {
      ok = fail("not a vector opcode");
    }
    if (ok) ok = check_groups();
    d_.legal = ok;
    if (!ok) d_.kind = Kind::Illegal;
    return d_;
  }

 private:
  bool fail(const char *why) {
    if (d_.reason.empty()) d_.reason = why;
    return false;
  }

  int      lmul() const { return vtype_.lmul_log2(); }
  unsigned sew() const { return vtype_.sew(); }

  bool check_vtype() {
    if (vtype_.vill()) return fail("vill is set");
    if (vtype_.vsew() > 3) return fail("reserved vsew");
    if (vtype_.vlmul() == 4) return fail("reserved vlmul");
    if ((vtype_.raw >> 8) & ((1ull << 55) - 1)) return fail("reserved vtype bits");
    if (lmul() < 0 && sew() > (kElen >> -lmul())) return fail("SEW above LMUL x ELEN");
    return true;
  }

  Operand group(unsigned reg, unsigned eew, int emul) {
    Operand op;
    op.used = true;
    op.reg  = reg;
    op.eew  = eew;
    op.emul = emul;
    op.regs = regs_of(emul);
    return op;
  }

  // A single register holding element 0 (scalar moves and reductions)
  Operand single(unsigned reg, unsigned eew) {
    Operand op = group(reg, eew, 0);
    single_.push_back(reg);
    return op;
  }

  Operand mask_reg(unsigned reg) { return group(reg, 1, 0); }

  // ------------------------------------------------------------------------
  // Arithmetic
  // ------------------------------------------------------------------------

  bool decode_arith() {
    const unsigned f3 = d_.funct3;
    const unsigned f6 = d_.funct6;
    if (f3 == OPCFG) return fail("vset instructions are executed by the host");

    unsigned form = 0;
    unsigned bit  = (f3 == OPIVV || f3 == OPMVV || f3 == OPFVV) ? V : (f3 == OPIVI ? I : X);
    if (f3 == OPIVV || f3 == OPIVX || f3 == OPIVI) {
      form    = kOpiForms[f6];
      d_.name = kOpiNames[f6];
    } else if (f3 == OPMVV || f3 == OPMVX) {
      form    = kOpmForms[f6];
      d_.name = kOpmNames[f6];
    } else {
      form    = kOpfForms[f6];
      d_.name = kOpfNames[f6];
    }
    if (!(form & bit)) return fail("reserved funct6 for this operand form");

    // Whole-register move does not depend on vtype
    if (f3 == OPIVI && f6 == 0x27) return decode_whole_move();

    if (!check_vtype()) return false;
    if (f3 == OPFVV || f3 == OPFVF) return decode_fp();
    d_.kind    = Kind::IntArith;
    d_.modeled = true;
    if (f3 == OPMVV || f3 == OPMVX) return decode_opm();
    return decode_opi();
  }

  bool decode_whole_move() {
    d_.kind    = Kind::IntArith;
    d_.modeled = true;
    d_.name    = "vmvnr";
    d_.uses_vtype = false;
    unsigned nr = d_.vs1 + 1;
    if (nr != 1 && nr != 2 && nr != 4 && nr != 8) return fail("reserved register count");
    if (!d_.vm) return fail("vmv<nr>r must be unmasked");
    int      emul = log2_of(nr);
    unsigned eew  = check_vtype_quiet() ? sew() : 8;
    d_.dst        = group(d_.vd, eew, emul);
    d_.src2       = group(d_.vs2, eew, emul);
    d_.whole      = true;
    d_.nf         = nr;
    return true;
  }

  bool check_vtype_quiet() {
    return !vtype_.vill() && vtype_.vsew() <= 3 && vtype_.vlmul() != 4 &&
           !(lmul() < 0 && sew() > (kElen >> -lmul()));
  }

  bool single_width(bool src1_vector) {
    d_.dst  = group(d_.vd, sew(), lmul());
    d_.src2 = group(d_.vs2, sew(), lmul());
    if (src1_vector) d_.src1 = group(d_.vs1, sew(), lmul());
    return true;
  }

  bool widening(bool wide_src2, bool src1_vector) {
    if (sew() * 2 > kElen) return fail("widening beyond ELEN");
    d_.dst  = group(d_.vd, sew() * 2, lmul() + 1);
    d_.src2 = wide_src2 ? group(d_.vs2, sew() * 2, lmul() + 1) : group(d_.vs2, sew(), lmul());
    if (src1_vector) d_.src1 = group(d_.vs1, sew(), lmul());
    return true;
  }

  bool narrowing(bool src1_vector) {
    if (sew() * 2 > kElen) return fail("narrowing source beyond ELEN");
    d_.dst  = group(d_.vd, sew(), lmul());
    d_.src2 = group(d_.vs2, sew() * 2, lmul() + 1);
    if (src1_vector) d_.src1 = group(d_.vs1, sew(), lmul());
    return true;
  }

  bool mask_result(bool src1_vector) {
    d_.dst  = mask_reg(d_.vd);
    d_.dst_is_mask = true;
    d_.src2 = group(d_.vs2, sew(), lmul());
    if (src1_vector) d_.src1 = group(d_.vs1, sew(), lmul());
    return true;
  }

  bool reduction(bool widen) {
    unsigned wide = widen ? sew() * 2 : sew();
    if (wide > kElen) return fail("widening reduction beyond ELEN");
    d_.dst              = single(d_.vd, wide);
    d_.src1             = single(d_.vs1, wide);
    d_.src2             = group(d_.vs2, sew(), lmul());
    d_.requires_vstart0 = true;
    reduction_          = true;
    return true;
  }

  bool decode_opi() {
    const unsigned f6 = d_.funct6;
    const bool     vv = d_.funct3 == OPIVV;
    switch (f6) {
      case 0x0c:  // vrgather
        single_width(vv);
        no_overlap_src1_ = no_overlap_src2_ = true;
        return true;
      case 0x0e:
        if (vv) {  // vrgatherei16
          int emul = lmul() + 4 - log2_of(sew());
          d_.name  = "vrgatherei16";
          d_.dst   = group(d_.vd, sew(), lmul());
          d_.src2  = group(d_.vs2, sew(), lmul());
          d_.src1  = group(d_.vs1, 16, emul);
          no_overlap_src1_ = no_overlap_src2_ = true;
          return true;
        }
        single_width(false);
        no_overlap_src2_ = true;
        return true;
      case 0x0f: return single_width(false);
      case 0x10:
      case 0x12:  // vadc, vsbc
        if (d_.vm) return fail("vadc and vsbc require vm=0");
        return single_width(vv);
      case 0x11:
      case 0x13:  // vmadc, vmsbc
        carry_is_not_mask_ = true;
        return mask_result(vv);
      case 0x17:
        if (d_.vm) {
          if (d_.vs2 != 0) return fail("vmv.v requires vs2=0");
          d_.name = "vmv.v";
          d_.dst  = group(d_.vd, sew(), lmul());
          if (vv) d_.src1 = group(d_.vs1, sew(), lmul());
          return true;
        }
        return single_width(vv);
      case 0x2c:
      case 0x2d:
      case 0x2e:
      case 0x2f: return narrowing(vv);
      case 0x30:
      case 0x31: return reduction(true);
      default: break;
    }
    if (f6 >= 0x18 && f6 <= 0x1f) return mask_result(vv);
    return single_width(vv);
  }

  bool decode_opm() {
    const unsigned f6 = d_.funct6;
    const bool     vv = d_.funct3 == OPMVV;
    if (f6 <= 0x07) return reduction(false);
    switch (f6) {
      case 0x0e:
        single_width(false);
        no_overlap_src2_ = true;
        return true;
      case 0x0f: return single_width(false);
      case 0x10:
        if (!d_.vm) return fail("scalar moves and vcpop.m/vfirst.m forms are unmasked or masked only as listed");
        return vv ? decode_wxunary0() : decode_rxunary0();
      case 0x12: return decode_xunary0();
      case 0x14: return decode_munary0();
      case 0x17:
        if (!d_.vm) return fail("vcompress requires vm=1");
        d_.dst              = group(d_.vd, sew(), lmul());
        d_.src2             = group(d_.vs2, sew(), lmul());
        d_.src1             = mask_reg(d_.vs1);
        d_.requires_vstart0 = true;
        no_overlap_src1_ = no_overlap_src2_ = true;
        return true;
      default: break;
    }
    if (f6 >= 0x18 && f6 <= 0x1f) {
      if (!d_.vm) return fail("mask logical instructions require vm=1");
      d_.dst         = mask_reg(d_.vd);
      d_.dst_is_mask = true;
      d_.src1        = mask_reg(d_.vs1);
      d_.src2        = mask_reg(d_.vs2);
      return true;
    }
    if (f6 >= 0x30 && f6 <= 0x33) return widening(false, vv);
    if (f6 >= 0x34 && f6 <= 0x37) return widening(true, vv);
    if (f6 >= 0x38) {
      widening(false, vv);
      if (!d_.reason.empty()) return false;
      if (f6 >= 0x3c) d_.src3 = d_.dst;
      return true;
    }
    single_width(vv);
    if (f6 == 0x29 || f6 == 0x2b || f6 == 0x2d || f6 == 0x2f) d_.src3 = d_.dst;
    return true;
  }

  // vmv.x.s, vcpop.m, vfirst.m
  bool decode_wxunary0() {
    d_.writes_scalar = true;
    switch (d_.vs1) {
      case 0x00:
        if (!d_.vm) return fail("vmv.x.s requires vm=1");
        d_.name = "vmv.x.s";
        d_.src2 = single(d_.vs2, sew());
        return true;
      case 0x10:
      case 0x11:
        d_.name             = d_.vs1 == 0x10 ? "vcpop.m" : "vfirst.m";
        d_.src2             = mask_reg(d_.vs2);
        d_.requires_vstart0 = true;
        return true;
      default: return fail("reserved VWXUNARY0 encoding");
    }
  }

  bool decode_rxunary0() {
    if (d_.vs2 != 0) return fail("reserved VRXUNARY0 encoding");
    if (!d_.vm) return fail("vmv.s.x requires vm=1");
    d_.name = "vmv.s.x";
    d_.dst  = single(d_.vd, sew());
    return true;
  }

  bool decode_xunary0() {
    unsigned factor;
    switch (d_.vs1) {
      case 2:
      case 3: factor = 8; break;
      case 4:
      case 5: factor = 4; break;
      case 6:
      case 7: factor = 2; break;
      default: return fail("reserved VXUNARY0 encoding");
    }
    d_.name = (d_.vs1 & 1) ? "vsext" : "vzext";
    if (sew() / factor < 8) return fail("extension source below 8 bits");
    d_.dst  = group(d_.vd, sew(), lmul());
    d_.src2 = group(d_.vs2, sew() / factor, lmul() - log2_of(factor));
    return true;
  }

  bool decode_munary0() {
    switch (d_.vs1) {
      case 0x01:
      case 0x02:
      case 0x03:
        d_.name             = d_.vs1 == 1 ? "vmsbf" : (d_.vs1 == 2 ? "vmsof" : "vmsif");
        d_.dst              = mask_reg(d_.vd);
        d_.dst_is_mask      = true;
        d_.src2             = mask_reg(d_.vs2);
        d_.requires_vstart0 = true;
        no_overlap_src2_    = true;
        mask_dst_not_v0_    = true;
        return true;
      case 0x10:
        d_.name             = "viota";
        d_.dst              = group(d_.vd, sew(), lmul());
        d_.src2             = mask_reg(d_.vs2);
        d_.requires_vstart0 = true;
        no_overlap_src2_    = true;
        return true;
      case 0x11:
        if (d_.vs2 != 0) return fail("vid requires vs2=0");
        d_.name = "vid";
        d_.dst  = group(d_.vd, sew(), lmul());
        return true;
      default: return fail("reserved VMUNARY0 encoding");
    }
  }

  // ------------------------------------------------------------------------
  // Floating point
  // ------------------------------------------------------------------------

  bool fp_width_ok(unsigned width) { return width == 32 || width == 64; }

  bool decode_fp() {
    const unsigned f6 = d_.funct6;
    const bool     vv = d_.funct3 == OPFVV;
    d_.kind           = Kind::FpArith;
    d_.modeled        = true;

    // Every OPFVV and OPFVF encoding is illegal under a reserved frm, the
    // scalar moves included
    if (frm_reserved_) return fail("reserved rounding mode in frm");

    if (f6 == 0x10) {
      if (!fp_width_ok(sew())) return fail("FP at SEW 8 or 16 needs Zvfh");
      if (!d_.vm) return fail("FP scalar moves require vm=1");
      if (vv) {
        if (d_.vs1 != 0) return fail("reserved VWFUNARY0 encoding");
        d_.name          = "vfmv.f.s";
        d_.writes_scalar = true;
        d_.src2          = single(d_.vs2, sew());
        return true;
      }
      if (d_.vs2 != 0) return fail("reserved VRFUNARY0 encoding");
      d_.name = "vfmv.s.f";
      d_.dst  = single(d_.vd, sew());
      return true;
    }

    if (f6 == 0x12) return decode_fp_convert();
    if (f6 == 0x13) {
      if (!fp_width_ok(sew())) return fail("FP at SEW 8 or 16 needs Zvfh");
      switch (d_.vs1) {
        case 0x00: d_.name = "vfsqrt"; break;
        case 0x04: d_.name = "vfrsqrt7"; break;
        case 0x05: d_.name = "vfrec7"; break;
        case 0x10: d_.name = "vfclass"; break;
        default: return fail("reserved VFUNARY1 encoding");
      }
      return single_width(false);
    }

    bool widen = f6 >= 0x30;
    if (widen) {
      if (sew() != 32) return fail("FP widening needs SEW 32");
    } else if (!fp_width_ok(sew())) {
      return fail("FP at SEW 8 or 16 needs Zvfh");
    }

    switch (f6) {
      case 0x01:
      case 0x03:
      case 0x05:
      case 0x07: return reduction(false);
      case 0x31:
      case 0x33: return reduction(true);
      case 0x0e:
        single_width(false);
        no_overlap_src2_ = true;
        return true;
      case 0x17:
        if (d_.vm) {
          if (d_.vs2 != 0) return fail("vfmv.v.f requires vs2=0");
          d_.name = "vfmv.v.f";
          d_.dst  = group(d_.vd, sew(), lmul());
          return true;
        }
        return single_width(false);
      case 0x20:
      case 0x21: return single_width(vv);
      default: break;
    }
    if (f6 >= 0x18 && f6 <= 0x1f) return mask_result(vv);
    if (f6 == 0x30 || f6 == 0x32 || f6 == 0x38) return widening(false, vv);
    if (f6 == 0x34 || f6 == 0x36) return widening(true, vv);
    if (f6 >= 0x3c) {
      if (!widening(false, vv)) return false;
      d_.src3 = d_.dst;
      return true;
    }
    single_width(vv);
    if (f6 >= 0x28 && f6 <= 0x2f) d_.src3 = d_.dst;
    return true;
  }

  bool decode_fp_convert() {
    unsigned kind = d_.vs1;
    const char *names[32] = {"vfcvt.xu.f", "vfcvt.x.f", "vfcvt.f.xu", "vfcvt.f.x", "", "",
                             "vfcvt.rtz.xu.f", "vfcvt.rtz.x.f", "vfwcvt.xu.f", "vfwcvt.x.f",
                             "vfwcvt.f.xu", "vfwcvt.f.x", "vfwcvt.f.f", "", "vfwcvt.rtz.xu.f",
                             "vfwcvt.rtz.x.f", "vfncvt.xu.f", "vfncvt.x.f", "vfncvt.f.xu",
                             "vfncvt.f.x", "vfncvt.f.f", "vfncvt.rod.f.f", "vfncvt.rtz.xu.f",
                             "vfncvt.rtz.x.f", "", "", "", "", "", "", "", ""};
    if (names[kind][0] == 0) return fail("reserved VFUNARY0 encoding");
    d_.name = names[kind];

    // Widths of the float side of each convert
    unsigned float_in  = 0;
    unsigned float_out = 0;
    if (kind < 8) {
      bool to_float = kind == 2 || kind == 3;
      (to_float ? float_out : float_in) = sew();
      if (!fp_width_ok(sew())) return fail("FP at SEW 8 or 16 needs Zvfh");
      return single_width(false);
    }
    if (kind < 16) {
      if (sew() * 2 > kElen) return fail("widening beyond ELEN");
      bool from_int = kind == 10 || kind == 11;
      bool f2f      = kind == 12;
      if (from_int) float_out = sew() * 2;
      else if (f2f) float_in = sew(), float_out = sew() * 2;
      else float_in = sew();
      if ((float_in && !fp_width_ok(float_in)) || (float_out && !fp_width_ok(float_out)))
        return fail("FP width needs Zvfh");
      return widening(false, false);
    }
    if (sew() * 2 > kElen) return fail("narrowing source beyond ELEN");
    bool to_int = kind == 16 || kind == 17 || kind == 22 || kind == 23;
    bool f2f    = kind == 20 || kind == 21;
    if (to_int) float_in = sew() * 2;
    else if (f2f) float_in = sew() * 2, float_out = sew();
    else float_out = sew();
    if ((float_in && !fp_width_ok(float_in)) || (float_out && !fp_width_ok(float_out)))
      return fail("FP width needs Zvfh");
    return narrowing(false);
  }

  // ------------------------------------------------------------------------
  // Loads and stores
  // ------------------------------------------------------------------------

  bool decode_memory(bool store) {
    const uint32_t insn  = d_.insn;
    unsigned       width = (insn >> 12) & 7;
    bool           mew   = (insn >> 28) & 1;
    d_.mop               = (insn >> 26) & 3;
    d_.nf                = ((insn >> 29) & 7) + 1;
    d_.lumop             = d_.vs2;
    d_.kind              = store ? Kind::Store : Kind::Load;
    d_.modeled           = true;

    switch (width) {
      case 0: d_.eew = 8; break;
      case 5: d_.eew = 16; break;
      case 6: d_.eew = 32; break;
      case 7: d_.eew = 64; break;
      default: return fail("scalar FP width");
    }
    if (mew) return fail("reserved mew");

    const unsigned data_reg = d_.vd;
    if (d_.mop == 0 && d_.lumop == 0x08) {
      d_.name       = store ? "vsr" : "vlr";
      d_.whole      = true;
      d_.uses_vtype = false;
      unsigned nf   = d_.nf;
      if (nf != 1 && nf != 2 && nf != 4 && nf != 8) return fail("reserved whole-register count");
      if (!d_.vm) return fail("whole-register access requires vm=1");
      if (store && d_.eew != 8) return fail("whole-register store requires EEW 8");
      Operand data = group(data_reg, d_.eew, log2_of(nf));
      (store ? d_.src3 : d_.dst) = data;
      d_.nf                      = 1;
      whole_regs_                = nf;
      return true;
    }

    if (!check_vtype()) return false;

    if (d_.mop == 0) {
      switch (d_.lumop) {
        case 0x00: break;
        case 0x0b:
          d_.mask = true;
          if (d_.eew != 8 || d_.nf != 1) return fail("mask access requires EEW 8 and nf 1");
          if (!d_.vm) return fail("mask access requires vm=1");
          d_.name = store ? "vsm" : "vlm";
          (store ? d_.src3 : d_.dst) = group(data_reg, 8, 0);
          return true;
        case 0x10:
          if (store) return fail("reserved sumop");
          d_.ff = true;
          break;
        default: return fail("reserved lumop");
      }
    }

    d_.indexed = d_.mop == 1 || d_.mop == 3;
    d_.ordered = d_.mop == 3;
    unsigned data_eew = d_.indexed ? sew() : d_.eew;
    int      emul     = d_.indexed ? lmul() : lmul() + log2_of(d_.eew) - log2_of(sew());
    if (emul < -3 || emul > 3) return fail("EMUL out of range");
    if (d_.indexed) {
      int index_emul = lmul() + log2_of(d_.eew) - log2_of(sew());
      if (index_emul < -3 || index_emul > 3) return fail("index EMUL out of range");
      d_.src2 = group(d_.vs2, d_.eew, index_emul);
    }
    Operand data = group(data_reg, data_eew, emul);
    if (d_.nf * data.regs > 8) return fail("nf x EMUL above 8");
    if (data_reg + d_.nf * data.regs > 32) return fail("segment past v31");
    (store ? d_.src3 : d_.dst) = data;
    if (!store && d_.indexed && d_.nf > 1) segment_index_no_overlap_ = true;
    d_.name = store ? "vs" : "vl";
    return true;
  }

  // ------------------------------------------------------------------------
  // Register group rules
  // ------------------------------------------------------------------------

  unsigned span(const Operand &op, bool data) const {
    if (data && whole_regs_) return whole_regs_;
    return op.regs * (data ? d_.nf : 1);
  }

  static bool overlaps(unsigned a, unsigned an, unsigned b, unsigned bn) {
    return a < b + bn && b < a + an;
  }

  bool aligned(const Operand &op, bool data) {
    if (!op.used) return true;
    if (op.emul < -3 || op.emul > 3) return fail("EMUL out of range");
    for (unsigned reg : single_)
      if (reg == op.reg && op.regs == 1) return true;
    if (op.reg % op.regs) return fail("misaligned register group");
    if (op.reg + span(op, data) > 32) return fail("register group past v31");
    return true;
  }

  // Overlap of a destination with one source, as the V specification's
  // section on vector operands allows it
  bool source_overlap(const Operand &src, bool forbid) {
    if (!src.used || !d_.dst.used) return true;
    const Operand &dst = d_.dst;
    unsigned       dn  = span(dst, true);
    if (!overlaps(dst.reg, dn, src.reg, src.regs)) return true;
    if (forbid) return fail("destination overlaps a source it may not");
    if (dst.eew == src.eew) return true;
    if (d_.nf > 1) return fail("segment destination overlaps a source");
    if (dst.eew < src.eew) {
      if (dst.reg == src.reg) return true;
      return fail("narrower destination overlaps a source above its lowest part");
    }
    if (src.emul >= 0 && src.reg + src.regs == dst.reg + dn) return true;
    return fail("wider destination overlaps a source outside its highest part");
  }

  bool check_groups() {
    if (!aligned(d_.dst, true) || !aligned(d_.src1, false) || !aligned(d_.src2, false) ||
        !aligned(d_.src3, d_.kind == Kind::Store))
      return false;
    if (reduction_) return true;

    if (!source_overlap(d_.src1, no_overlap_src1_)) return false;
    if (!source_overlap(d_.src2, no_overlap_src2_ || segment_index_no_overlap_)) return false;

    // Masked destination against v0
    bool uses_v0 = !d_.vm;
    if (uses_v0 && d_.dst.used && d_.dst.reg == 0) {
      bool mask_dst = d_.dst_is_mask && !mask_dst_not_v0_;
      if (!mask_dst) return fail("masked destination overlaps v0");
    }
    if (carry_is_not_mask_) return true;
    return true;
  }

  Decoded              d_;
  Vtype                vtype_;
  std::vector<unsigned> single_;
  unsigned             whole_regs_               = 0;
  bool                 reduction_                = false;
  bool                 no_overlap_src1_          = false;
  bool                 no_overlap_src2_          = false;
  bool                 segment_index_no_overlap_ = false;
  bool                 mask_dst_not_v0_          = false;
  bool                 carry_is_not_mask_        = false;

 public:
  bool frm_reserved_ = false;
};

}  // namespace

// ----------------------------------------------------------------------------
// Entry points
// ----------------------------------------------------------------------------

Vtype Vtype::make(unsigned sew, int lmul_log2, bool vta, bool vma) {
  Vtype v;
  unsigned vsew = 31 - __builtin_clz(sew / 8);
  v.raw = (uint64_t(vma) << 7) | (uint64_t(vta) << 6) | (vsew << 3) | (unsigned(lmul_log2) & 7);
  return v;
}

unsigned vlmax(const Vtype &vtype) {
  int lmul = vtype.lmul_log2();
  unsigned base = kVlen / vtype.sew();
  return lmul >= 0 ? base << lmul : base >> -lmul;
}

Decoded decode(uint32_t insn, const Vtype &vtype, unsigned frm) {
  Decoder decoder(insn, vtype);
  decoder.frm_reserved_ = frm > 4;
  return decoder.run();
}

}  // namespace ncv

// ============================================================================
// ncv_model.h
// Transaction-level reference model of RISC-V V 1.0
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace ncv {

// ----------------------------------------------------------------------------
// Machine parameters
// ----------------------------------------------------------------------------

constexpr unsigned kVlen     = 512;
constexpr unsigned kVlenb    = kVlen / 8;
constexpr unsigned kElen     = 64;
constexpr unsigned kNumVregs = 32;

// ----------------------------------------------------------------------------
// Exception causes
// ----------------------------------------------------------------------------

enum Cause : unsigned {
  CAUSE_ILLEGAL_INSN     = 2,
  CAUSE_LOAD_ACCESS      = 5,
  CAUSE_STORE_ACCESS     = 7,
  CAUSE_LOAD_PAGE_FAULT  = 13,
  CAUSE_STORE_PAGE_FAULT = 15,
  CAUSE_HARDWARE_ERROR   = 19,
};

// ----------------------------------------------------------------------------
// vtype fields
// ----------------------------------------------------------------------------

struct Vtype {
  uint64_t raw = 0;

  bool     vill() const { return (raw >> 63) & 1; }
  bool     vma() const { return (raw >> 7) & 1; }
  bool     vta() const { return (raw >> 6) & 1; }
  unsigned vsew() const { return (raw >> 3) & 7; }
  unsigned vlmul() const { return raw & 7; }
  unsigned sew() const { return 8u << vsew(); }
  // LMUL as log2, -3 to 3; vlmul 4 is reserved and reported as 4
  int      lmul_log2() const { return vlmul() < 4 ? int(vlmul()) : (vlmul() == 4 ? 4 : int(vlmul()) - 8); }

  static Vtype make(unsigned sew, int lmul_log2, bool vta, bool vma);
};

// VLMAX for a vtype that is legal
unsigned vlmax(const Vtype &vtype);

// ----------------------------------------------------------------------------
// Request and completion of one instruction
// ----------------------------------------------------------------------------

struct Request {
  uint32_t insn   = 0;
  uint64_t rs1    = 0;  // x[rs1], or f[rs1] NaN-boxed for .vf forms
  uint64_t rs2    = 0;  // x[rs2] (stride)
  Vtype    vtype  = {};
  uint64_t vl     = 0;
  uint64_t vstart = 0;
  unsigned frm    = 0;
  unsigned vxrm   = 0;
};

struct Completion {
  bool        exception  = false;
  unsigned    cause      = 0;
  uint64_t    vstart     = 0;  // faulting element on an exception, else 0
  bool        vl_trimmed = false;
  uint64_t    vl         = 0;  // new vl when trimmed by fault-only-first
  unsigned    fflags     = 0;
  bool        vxsat      = false;
  bool        has_scalar = false;
  uint64_t    scalar     = 0;  // x[rd] or NaN-boxed f[rd]
  bool        modeled    = true;  // false when the model cannot execute it
  std::string reason;            // why an encoding is illegal
};

// ----------------------------------------------------------------------------
// Memory seen by the model
// ----------------------------------------------------------------------------

class Memory {
 public:
  virtual ~Memory() = default;

  // Returns 0 when the access may go ahead, else the exception cause
  virtual unsigned check(uint64_t vaddr, unsigned bytes, bool store) = 0;
  virtual uint8_t  read8(uint64_t vaddr)                              = 0;
  virtual void     write8(uint64_t vaddr, uint8_t value)              = 0;
};

// ----------------------------------------------------------------------------
// Decoded instruction
// ----------------------------------------------------------------------------

enum class Kind {
  Illegal,
  IntArith,   // OPIVV, OPIVX, OPIVI, OPMVV, OPMVX
  FpArith,    // OPFVV, OPFVF
  Load,
  Store,
};

// One vector register operand, with its element width and group size
struct Operand {
  bool     used    = false;
  unsigned reg     = 0;
  unsigned eew     = 0;  // bits, 1 for a mask register
  int      emul    = 0;  // log2, -3 to 3
  unsigned regs    = 1;  // registers occupied
};

struct Decoded {
  Kind        kind     = Kind::Illegal;
  bool        legal    = false;
  bool        modeled  = false;  // the model can execute it
  std::string name;
  std::string reason;

  uint32_t insn   = 0;
  unsigned funct6 = 0;
  unsigned funct3 = 0;
  unsigned vd     = 0;
  unsigned vs1    = 0;
  unsigned vs2    = 0;
  bool     vm     = true;  // true when unmasked

  // Memory fields
  unsigned mop    = 0;
  unsigned lumop  = 0;
  unsigned nf     = 1;  // fields
  unsigned eew    = 0;  // data or index EEW in bits
  bool     whole  = false;
  bool     mask   = false;
  bool     ff     = false;
  bool     indexed = false;
  bool     ordered = false;

  Operand dst;
  Operand src1;
  Operand src2;
  Operand src3;  // vd read as a source (multiply-add, stores)

  bool dst_is_mask      = false;
  bool writes_scalar    = false;
  bool requires_vstart0 = false;
  bool uses_vtype       = true;
};

// frm is checked for the operations that round
Decoded decode(uint32_t insn, const Vtype &vtype, unsigned frm = 0);

// ----------------------------------------------------------------------------
// Architectural state and execution
// ----------------------------------------------------------------------------

// How agnostic elements are written
enum class AgnosticPolicy {
  AllOnes,  // every agnostic byte becomes 0xff
  Either,   // bytes keep the old value and are marked, checkers accept 0xff too
};

class Model {
 public:
  Model();

  Completion execute(const Request &request, Memory &memory);

  // Register state as bytes, element 0 first
  uint8_t  byte(unsigned reg, unsigned index) const { return vreg_[reg][index]; }
  void     set_byte(unsigned reg, unsigned index, uint8_t value) { vreg_[reg][index] = value; }
  bool     agnostic(unsigned reg, unsigned index) const { return agnostic_[reg][index]; }
  uint64_t element(unsigned reg, unsigned eew, unsigned index) const;
  void     set_element(unsigned reg, unsigned eew, unsigned index, uint64_t value);
  bool     mask_bit(unsigned reg, unsigned index) const;

  // True when a byte seen in the design is acceptable for this register byte
  bool byte_matches(unsigned reg, unsigned index, uint8_t seen) const;

  AgnosticPolicy policy = AgnosticPolicy::AllOnes;

  // The next load or store faults at this active element with this cause,
  // as a poisoned index, address or data word makes it, -1 for none
  int64_t  inject_fault_element = -1;
  unsigned inject_fault_cause   = 0;

  // The injected fault stands for a poisoned data word rather than an
  // address, index or mask word. A store then yields to an address fault at
  // that element. A load has found the word uncorrectable in its load buffer,
  // so it writes its whole destination before it traps at the element.
  bool inject_fault_data = false;

  // Accrued state, as the host would hold it
  unsigned fflags = 0;
  bool     vxsat  = false;

 private:
  struct Context;

  void exec_int(const Decoded &d, Context &c);
  void exec_fp(const Decoded &d, Context &c);
  void exec_load(const Decoded &d, Context &c, Memory &memory, int64_t fault_element,
                 unsigned fault_cause, bool fault_data);
  void exec_store(const Decoded &d, Context &c, Memory &memory, int64_t fault_element,
                  unsigned fault_cause, bool fault_data);

  void write_agnostic(unsigned reg, unsigned eew, unsigned index);
  void write_agnostic_mask(unsigned reg, unsigned index);
  void write_mask_bit(unsigned reg, unsigned index, bool value);

  std::array<std::array<uint8_t, kVlenb>, kNumVregs> vreg_{};
  std::array<std::array<bool, kVlenb>, kNumVregs>    agnostic_{};
};

}  // namespace ncv

// ============================================================================
// tb_vpi.h
// VPI access to storage macros and issue events
// ============================================================================

#pragma once

#include <algorithm>
#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "tb_env.h"
#include "verilated_vpi.h"

namespace tb {

// ----------------------------------------------------------------------------
// One public signal or memory
// ----------------------------------------------------------------------------

// Looks a name up below the testbench top, whichever root prefix the
// simulator uses
inline vpiHandle vpi_find(const std::string &path) {
  for (const char *root : {"ncv_tb.", "TOP.ncv_tb.", "TOP."}) {
    std::string name = root + path;
    vpiHandle   h    = vpi_handle_by_name(const_cast<PLI_BYTE8 *>(name.c_str()), nullptr);
    if (h) return h;
  }
  return nullptr;
}

// Value of a handle as 64-bit words, least significant first
inline std::vector<uint64_t> vpi_read(vpiHandle h, unsigned bits) {
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(h, &value);
  std::vector<uint64_t> words((bits + 63) / 64, 0);
  for (unsigned k = 0; k < (bits + 31) / 32; k++)
    words[k / 2] |= uint64_t(uint32_t(value.value.vector[k].aval)) << (32 * (k % 2));
  return words;
}

inline void vpi_write(vpiHandle h, const std::vector<uint64_t> &words, unsigned bits) {
  std::vector<s_vpi_vecval> vector((bits + 31) / 32);
  for (unsigned k = 0; k < vector.size(); k++) {
    vector[k].aval = PLI_INT32(uint32_t(words[k / 2] >> (32 * (k % 2))));
    vector[k].bval = 0;
  }
  s_vpi_value value;
  value.format       = vpiVectorVal;
  value.value.vector = vector.data();
  vpi_put_value(h, &value, nullptr, vpiNoDelay);
}

// ----------------------------------------------------------------------------
// SECDED code and double-bit flips
// ----------------------------------------------------------------------------

// Column of bit 0 to 71 of a stored word, rebuilt from the construction rule
// of the code: the weight-3 bytes in ascending order for data bits 0 to 55,
// the eight left rotations of 0x1f for data bits 56 to 63, then 1 << k for
// check bit k
inline uint8_t secded_column(unsigned bit) {
  if (bit >= 64) return uint8_t(1u << (bit - 64));
  if (bit >= 56) {
    unsigned rotate = bit - 56;
    return uint8_t(((0x1fu << rotate) | (0x1fu >> (8 - rotate))) & 0xff);
  }
  unsigned index = 0;
  for (unsigned value = 0; value < 256; value++) {
    if (__builtin_popcount(value) != 3) continue;
    if (index++ == bit) return uint8_t(value);
  }
  return 0;
}

inline uint8_t secded_check(uint64_t data) {
  uint8_t check = 0;
  for (unsigned bit = 0; bit < 64; bit++)
    if ((data >> bit) & 1) check ^= secded_column(bit);
  return check;
}

// A poisoned word carries its check bits inverted
constexpr uint8_t kPoisonSyndrome = 0xff;

// A double error on two bits whose columns are complementary has the poison
// syndrome, so it reads as poison and is not counted. These are the data bit
// pairs (0, 59), (3, 60), (9, 61), (19, 62), (34, 63), (35, 58), (50, 57) and
// (55, 56).
inline bool poison_pair(unsigned first, unsigned second) {
  return (secded_column(first) ^ secded_column(second)) == kPoisonSyndrome;
}

// Two distinct bits of the first width bits of a stored word, redrawn until
// their flip is counted as uncorrectable
inline std::pair<unsigned, unsigned> uncorrectable_pair(Rng &rng, unsigned width) {
  for (;;) {
    unsigned first  = unsigned(rng.below(width));
    unsigned second = unsigned(rng.below(width));
    if (first != second && !poison_pair(first, second)) return {first, second};
  }
}

// ----------------------------------------------------------------------------
// Register file words
// ----------------------------------------------------------------------------

// Physical register p, beat b sits in bank {p[0], b}, row p[5:1]. A lane word
// is 72 bits (data 0..63, check 64..71) split over two 46-bit macros: column
// 0 holds bits 0..45, column 1 bits 46..71 in its bits 0..25.
class VrfMacros {
 public:
  static constexpr unsigned kPregs       = 64;
  static constexpr unsigned kBeats       = 2;
  static constexpr unsigned kLanes       = 4;
  static constexpr unsigned kColumnBits  = 46;
  static constexpr unsigned kWordBits    = 72;

  struct Word {
    uint64_t data  = 0;
    unsigned check = 0;
  };

  // Returns an empty string when every macro was found
  std::string open() {
    for (unsigned bank = 0; bank < 4; bank++)
      for (unsigned lane = 0; lane < kLanes; lane++)
        for (unsigned column = 0; column < 2; column++) {
          std::string path = "u_top.u_vrf.gen_bank[" + std::to_string(bank) + "].u_bank.gen_lane[" +
                             std::to_string(lane) + "].u_ram.gen_bank[0].gen_column[" +
                             std::to_string(column) + "].gen_32x46.u_macro.mem";
          vpiHandle h = vpi_find(path);
          if (!h) return "no VPI handle for " + path;
          memories_[bank][lane][column] = h;
        }
    return "";
  }

  Word read(unsigned preg, unsigned beat, unsigned lane) const {
    uint64_t low  = column(preg, beat, lane, 0);
    uint64_t high = column(preg, beat, lane, 1);
    Word     word;
    word.data  = low | (high << kColumnBits);
    word.check = unsigned(high >> (64 - kColumnBits)) & 0xff;
    return word;
  }

  // Inverts one stored bit, 0 to 71
  void flip(unsigned preg, unsigned beat, unsigned lane, unsigned bit) {
    unsigned col    = bit < kColumnBits ? 0 : 1;
    unsigned offset = bit < kColumnBits ? bit : bit - kColumnBits;
    vpiHandle h     = row_handle(preg, beat, lane, col);
    uint64_t  value = vpi_read(h, kColumnBits)[0] ^ (1ull << offset);
    vpi_write(h, {value}, kColumnBits);
  }

 private:
  vpiHandle row_handle(unsigned preg, unsigned beat, unsigned lane, unsigned col) const {
    unsigned bank = ((preg & 1) << 1) | beat;
    return vpi_handle_by_index(memories_[bank][lane][col], PLI_INT32(preg >> 1));
  }

  uint64_t column(unsigned preg, unsigned beat, unsigned lane, unsigned col) const {
    return vpi_read(row_handle(preg, beat, lane, col), kColumnBits)[0];
  }

  vpiHandle memories_[4][kLanes][2] = {};
};

// ----------------------------------------------------------------------------
// Load and store buffer rows
// ----------------------------------------------------------------------------

// A buffer row is 288 bits over seven fakeregfile_32x46 columns of one of two
// banks. Even rows sit in bank 0 and odd rows in bank 1, at macro row
// row / 2. Column c holds row bits 46c to 46c + 45. Where a word's data bits
// lie in the row is found by content, so the tests take no layout for granted.
class BufferMacros {
 public:
  static constexpr unsigned kBanks       = 2;
  static constexpr unsigned kColumns     = 7;
  static constexpr unsigned kColumnBits  = 46;
  static constexpr unsigned kRowBits     = kColumns * kColumnBits;
  static constexpr unsigned kRows        = 64;

  using Bits = std::vector<uint64_t>;  // row bits, least significant first

  // prefix names the owner of the two banks, e.g. "u_top.u_mem.u_rdeng"
  std::string open(const std::string &prefix) {
    for (unsigned bank = 0; bank < kBanks; bank++)
      for (unsigned column = 0; column < kColumns; column++) {
        std::string macro = prefix + ".gen_bank[" + std::to_string(bank) +
                            "].u_ram.gen_bank[0].gen_column[" + std::to_string(column) +
                            "].gen_32x46.u_macro.";
        Port &port = ports_[bank][column];
        port.mem   = vpi_find(macro + "mem");
        port.wen   = vpi_find(macro + "wen_in");
        port.waddr = vpi_find(macro + "waddr_in");
        port.ren   = vpi_find(macro + "ren_in");
        port.raddr = vpi_find(macro + "raddr_in");
        if (!port.mem || !port.wen || !port.waddr || !port.ren || !port.raddr)
          return "no VPI handle for the ports or array of " + macro;
      }
    return "";
  }

  Bits read(unsigned row) const {
    Bits bits((kRowBits + 63) / 64, 0);
    for (unsigned column = 0; column < kColumns; column++) {
      uint64_t value = vpi_read(row_handle(row, column), kColumnBits)[0];
      for (unsigned k = 0; k < kColumnBits; k++)
        if ((value >> k) & 1) set(bits, column * kColumnBits + k);
    }
    return bits;
  }

  // Inverts one stored bit, 0 to kRowBits - 1
  void flip(unsigned row, unsigned bit) {
    vpiHandle h     = row_handle(row, bit / kColumnBits);
    uint64_t  value = vpi_read(h, kColumnBits)[0] ^ (1ull << (bit % kColumnBits));
    vpi_write(h, {value}, kColumnBits);
  }

  // Rows that any column writes or reads at the coming clock edge, sampled
  // with the inputs of the cycle applied
  std::vector<unsigned> writes() const { return events(true); }
  std::vector<unsigned> reads() const { return events(false); }

  // Bit offsets in bits where a 64-bit value starts
  static std::vector<unsigned> find(const Bits &bits, uint64_t value) {
    std::vector<unsigned> found;
    for (unsigned offset = 0; offset + 64 <= kRowBits; offset++) {
      uint64_t word = 0;
      for (unsigned k = 0; k < 64; k++) word |= uint64_t(get(bits, offset + k)) << k;
      if (word == value) found.push_back(offset);
    }
    return found;
  }

 private:
  struct Port {
    vpiHandle mem   = nullptr;
    vpiHandle wen   = nullptr;
    vpiHandle waddr = nullptr;
    vpiHandle ren   = nullptr;
    vpiHandle raddr = nullptr;
  };

  static bool get(const Bits &bits, unsigned bit) { return (bits[bit / 64] >> (bit % 64)) & 1; }
  static void set(Bits &bits, unsigned bit) { bits[bit / 64] |= 1ull << (bit % 64); }

  vpiHandle row_handle(unsigned row, unsigned column) const {
    return vpi_handle_by_index(ports_[row % kBanks][column].mem, PLI_INT32(row / kBanks));
  }

  std::vector<unsigned> events(bool write) const {
    std::vector<unsigned> rows;
    for (unsigned bank = 0; bank < kBanks; bank++)
      for (unsigned column = 0; column < kColumns; column++) {
        const Port &port = ports_[bank][column];
        if (!vpi_read(write ? port.wen : port.ren, 1)[0]) continue;
        unsigned address = unsigned(vpi_read(write ? port.waddr : port.raddr, 5)[0]);
        unsigned row     = address * kBanks + bank;
        if (std::find(rows.begin(), rows.end(), row) == rows.end()) rows.push_back(row);
      }
    return rows;
  }

  Port ports_[kBanks][kColumns] = {};
};

// ----------------------------------------------------------------------------
// Issue selection events
// ----------------------------------------------------------------------------

// select_valid and select_rob_id of ncv_top, one entry per issue queue
class IssueSelect {
 public:
  static constexpr unsigned kQueues = 4;
  static constexpr unsigned kRobW   = 6;  // ROB index and wrap bit

  std::string open() {
    valid_ = vpi_find("u_top.select_valid");
    rob_   = vpi_find("u_top.select_rob_id");
    if (!valid_) return "no VPI handle for u_top.select_valid";
    if (!rob_) return "no VPI handle for u_top.select_rob_id";
    return "";
  }

  // True when queue q selects an entry this cycle, with its ROB index
  bool selected(unsigned queue, unsigned &rob) const {
    uint64_t valid = vpi_read(valid_, kQueues)[0];
    uint64_t ids   = vpi_read(rob_, kQueues * kRobW)[0];
    rob            = unsigned(ids >> (kRobW * queue)) & 31;
    return (valid >> queue) & 1;
  }

  // True when any queue selects ROB index rob this cycle
  bool selects(unsigned rob) const {
    for (unsigned queue = 0; queue < kQueues; queue++) {
      unsigned seen = 0;
      if (selected(queue, seen) && seen == rob) return true;
    }
    return false;
  }

 private:
  vpiHandle valid_ = nullptr;
  vpiHandle rob_   = nullptr;
};

}  // namespace tb

// ============================================================================
// lane_common.h
// Shared helpers for the integer lane tests
// ============================================================================

#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>

typedef unsigned __int128 u128;
typedef __int128 i128;

// ----------------------------------------------------------------------------
// Random source
// ----------------------------------------------------------------------------

struct Rng {
  uint64_t state;
  explicit Rng(uint64_t seed) : state(seed ? seed : 1) {}
  uint64_t next() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  }
  unsigned below(unsigned n) { return static_cast<unsigned>(next() % n); }
};

// Element values with a bias towards the edges of each element
inline uint64_t edge_word(Rng &rng) {
  uint64_t word = 0;
  for (int b = 0; b < 8; b++) {
    uint64_t byte;
    switch (rng.below(8)) {
      case 0: byte = 0x00; break;
      case 1: byte = 0xff; break;
      case 2: byte = 0x80; break;
      case 3: byte = 0x7f; break;
      case 4: byte = 0x01; break;
      default: byte = rng.next() & 0xff; break;
    }
    word |= byte << (8 * b);
  }
  return word;
}

inline uint64_t operand(Rng &rng) { return rng.below(2) ? rng.next() : edge_word(rng); }

// ----------------------------------------------------------------------------
// Element access
// ----------------------------------------------------------------------------

inline uint64_t width_mask(unsigned width) {
  return width >= 64 ? ~0ull : ((1ull << width) - 1);
}

inline uint64_t get_elem(uint64_t word, unsigned width, unsigned index) {
  return (word >> (width * index)) & width_mask(width);
}

inline int64_t sext(uint64_t value, unsigned width) {
  if (width >= 64) return static_cast<int64_t>(value);
  uint64_t sign = 1ull << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

inline uint64_t put_elem(uint64_t word, unsigned width, unsigned index, uint64_t value) {
  uint64_t mask = width_mask(width) << (width * index);
  return (word & ~mask) | ((value << (width * index)) & mask);
}

// Rounding increment of the V specification for a shift by d
inline uint64_t round_increment(u128 value, unsigned d, unsigned vxrm) {
  if (d == 0) return 0;
  auto bit = [&](unsigned i) -> unsigned { return static_cast<unsigned>((value >> i) & 1); };
  u128 below_guard = d >= 2 ? (value & ((static_cast<u128>(1) << (d - 1)) - 1)) : 0;
  u128 all_below   = value & ((static_cast<u128>(1) << d) - 1);
  switch (vxrm) {
    case 0: return bit(d - 1);
    case 1: return bit(d - 1) & ((below_guard != 0) | bit(d));
    case 2: return 0;
    default: return !bit(d) & (all_below != 0);
  }
}

// ----------------------------------------------------------------------------
// Checking
// ----------------------------------------------------------------------------

struct Checker {
  unsigned long checks = 0;
  unsigned long errors = 0;
  template <typename Describe>
  void expect(bool ok, Describe describe) {
    checks++;
    if (!ok) {
      errors++;
      if (errors <= 20) describe();
    }
  }
  int finish(const char *name) {
    std::printf("%s: %lu checks, %lu errors\n", name, checks, errors);
    if (checks == 0) {
      std::printf("%s: FAIL (nothing checked)\n", name);
      return 1;
    }
    std::printf("%s: %s\n", name, errors ? "FAIL" : "PASS");
    return errors ? 1 : 0;
  }
};

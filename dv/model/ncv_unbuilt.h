// ============================================================================
// ncv_unbuilt.h
// Decoded instructions whose execution is not yet built
// ============================================================================

#pragma once

#include <cstring>

#include "ncv_model.h"

namespace ncv {

// ----------------------------------------------------------------------------
// Not-built table
// ----------------------------------------------------------------------------

// Every instruction matched here completes with cause 2 and vstart 0.
// Delete a row when its unit lands.

enum class UnbuiltMatch {
  Name,     // decoded name equal to text
  Prefix,   // decoded name starts with text
  Strided,  // strided load or store
  Indexed,  // indexed load or store, ordered or not
  IndexedStore,
  Segment,  // nf above 1, whole-register forms excepted
  FaultOnlyFirst,
};

struct UnbuiltRow {
  UnbuiltMatch match;
  const char  *text;
};

constexpr UnbuiltRow kUnbuilt[] = {
    // Memory
    {UnbuiltMatch::IndexedStore, ""},
    {UnbuiltMatch::Segment, ""},
};

inline bool unbuilt_row_matches(const UnbuiltRow &row, const Decoded &d) {
  const bool memory = d.kind == Kind::Load || d.kind == Kind::Store;
  switch (row.match) {
    case UnbuiltMatch::Name: return d.name == row.text;
    case UnbuiltMatch::Prefix: return d.name.compare(0, std::strlen(row.text), row.text) == 0;
    case UnbuiltMatch::Strided: return memory && d.mop == 2;
    case UnbuiltMatch::Indexed: return memory && d.indexed;
    case UnbuiltMatch::IndexedStore: return d.kind == Kind::Store && d.indexed;
    case UnbuiltMatch::Segment: return memory && !d.whole && d.nf > 1;
    case UnbuiltMatch::FaultOnlyFirst: return memory && d.ff;
  }
  return false;
}

inline bool unbuilt(const Decoded &d) {
  for (const UnbuiltRow &row : kUnbuilt)
    if (unbuilt_row_matches(row, d)) return true;
  return false;
}

}  // namespace ncv

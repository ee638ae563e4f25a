// ============================================================================
// tb_tests.h
// Registry of top-level tests
// ============================================================================

#pragma once

#include <functional>
#include <map>
#include <string>

namespace tb {

class Harness;

using TestFunction = std::function<bool(Harness &)>;

const std::map<std::string, TestFunction> &tests();

// Target tests of tb_perf.cpp
bool test_fma_chain(Harness &h);
bool test_gather(Harness &h);

}  // namespace tb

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

}  // namespace tb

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
bool test_reads_outstanding(Harness &h);

// Front-end, FP reduction and SECDED tests of tb_tests_core.cpp
bool test_r2_kill_producer(Harness &h);
bool test_r2_report_last_write(Harness &h);
bool test_r3_mixed_lmul(Harness &h);
bool test_secded_fma(Harness &h);
bool test_secded_reduction(Harness &h);
bool test_secded_fp_reduction(Harness &h);
bool test_secded_fp_reduction_sources(Harness &h);
bool test_random_fp_reduction(Harness &h);
bool test_random_fp_reduction_spec(Harness &h);
bool test_random_fp_reduction_kill_all(Harness &h);
bool test_ras_collisions(Harness &h);

}  // namespace tb

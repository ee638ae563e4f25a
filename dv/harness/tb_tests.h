// ============================================================================
// tb_tests.h
// Registry of top-level tests
// ============================================================================

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "ncv_model.h"

namespace tb {

class Harness;

using TestFunction = std::function<bool(Harness &)>;

const std::map<std::string, TestFunction> &tests();

// Model request for one instruction word
inline ncv::Request make(uint32_t insn, unsigned sew, int lmul, uint64_t vl, bool vta = false,
                         bool vma = false, uint64_t rs1 = 0, uint64_t rs2 = 0) {
  ncv::Request r;
  r.insn  = insn;
  r.vtype = ncv::Vtype::make(sew, lmul, vta, vma);
  r.vl    = vl;
  r.rs1   = rs1;
  r.rs2   = rs2;
  return r;
}

// Reset, run the program to its end and make the final checks
bool finish(Harness &h);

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

// Form, fault and traffic tests of tb_tests_mem.cpp
bool test_mem_matrix_strided(Harness &h);
bool test_mem_matrix_indexed(Harness &h);
bool test_mem_matrix_segment(Harness &h);
bool test_mem_matrix_segment_indexed(Harness &h);
bool test_mem_backpressure(Harness &h);
bool test_mem_faults_forms(Harness &h);
bool test_fault_first_gather(Harness &h);
bool test_reset_traffic_stores(Harness &h);
bool test_poison_store_forms(Harness &h);
bool test_row_reuse_held(Harness &h);
bool test_row_reuse_inactive_segment_strided(Harness &h);
bool test_row_reuse_inactive_segment_unit(Harness &h);
bool test_row_reuse_inactive_unit_strided(Harness &h);
bool test_row_reuse_inactive_strided_strided(Harness &h);
bool test_row_reuse_inactive_strided_unit(Harness &h);
bool test_row_reuse_random(Harness &h);
bool test_ring_lap_skip(Harness &h);
bool test_ring_lap_skip_second(Harness &h);
bool test_ring_lap_skip_segment(Harness &h);
bool test_ring_lap_random(Harness &h);

// Conversion, extension and RAS register tests of tb_tests_cov.cpp
bool test_fp_special(Harness &h);
bool test_int_extend(Harness &h);
bool test_ras_log(Harness &h);

// Ordering and gather reductions of tb_tests_reduce.cpp
bool test_store_load_order(Harness &h);
bool test_gather_index_widths(Harness &h);

// Compress, FP reduction and read contention tests of tb_tests_perm.cpp
bool test_compress_full(Harness &h);
bool test_fp_reduction_inf(Harness &h);
bool test_reduction_contention(Harness &h);

// Buffer bit flips, x0 strides, trimmed vl and late responses across a unit
// reset of tb_tests_ras.cpp
bool test_ldb_single(Harness &h);
bool test_ldb_double(Harness &h);
bool test_ldb_double_first(Harness &h);
bool test_stb_single(Harness &h);
bool test_stb_double(Harness &h);
bool test_ldb_two_classes(Harness &h);
bool test_ldb_double_unused(Harness &h);
bool test_buffer_collisions(Harness &h);
bool test_stride_x0(Harness &h);
bool test_fault_first_trim(Harness &h);
bool test_late_b_unit_reset(Harness &h);
bool test_late_b_unit_reset_reuse(Harness &h);
bool test_late_r_unit_reset(Harness &h);

// Lost B responses, mask poison, long strides and store bandwidth of
// tb_tests_store.cpp
bool test_lost_write(Harness &h);
bool test_lost_write_chained(Harness &h);
bool test_poison_mask(Harness &h);
bool test_strided_store_long(Harness &h);
bool test_bw_copy(Harness &h);
bool test_bw_vse64_shared(Harness &h);

// Indexed store matrix, poisoned faulting stores and partway segment faults
// of tb_tests_rules.cpp
bool test_store_index_matrix(Harness &h);
bool test_poison_store_fault(Harness &h);
bool test_segment_fault_partway(Harness &h);

// Held address channels, memory idle and expired reads of tb_tests_idle.cpp
bool test_idle_ar_held(Harness &h);
bool test_idle_ar_held_unit_reset(Harness &h);
bool test_idle_aw_held(Harness &h);
bool test_idle_aw_held_unit_reset(Harness &h);
bool test_expire_rows_reused(Harness &h);

// Every load and store form of the V extension, as the harness names them
inline const std::vector<std::string> kEveryForm = {
    "unit-stride load",
    "unit-stride store",
    "strided load",
    "strided store",
    "ordered indexed load",
    "ordered indexed store",
    "unordered indexed load",
    "unordered indexed store",
    "unit-stride segment load",
    "unit-stride segment store",
    "strided segment load",
    "strided segment store",
    "ordered indexed segment load",
    "ordered indexed segment store",
    "unordered indexed segment load",
    "unordered indexed segment store",
    "whole-register load",
    "whole-register store",
    "mask load",
    "mask store",
    "fault-only-first load",
    "fault-only-first segment load",
};

}  // namespace tb

# ============================================================================
# test.mk
# Lane FMA unit test against the SoftFloat vectors
# ============================================================================

FPU_BUILD    ?= build/fpu/fma
FPU_RTL      := rtl/ncv_fpu_lzc.sv rtl/ncv_fpu_fma_align.sv rtl/ncv_fpu_fma_mul.sv \
                rtl/ncv_fpu_fma_shift.sv rtl/ncv_fpu_fma_add.sv rtl/ncv_fpu_fma_norm.sv rtl/ncv_fpu_fma_round.sv \
                rtl/ncv_fpu_fma_path.sv rtl/ncv_fpu_fma.sv
FPU_CASES    := $(sort $(wildcard dv/tests/cases/fpu_fma_*.txt))
FPU_SEED     ?= 1

$(FPU_BUILD)/Vtb_fpu_fma: $(FPU_RTL) dv/unit/fpu/tb_fpu_fma.sv dv/unit/fpu/tb_fpu_fma.cpp
	mkdir -p $(FPU_BUILD)
	verilator --cc --exe --build -j 2 --assert -Wall -Wno-fatal --top-module tb_fpu_fma \
	  -Mdir $(FPU_BUILD) -o Vtb_fpu_fma \
	  $(FPU_RTL) dv/unit/fpu/tb_fpu_fma.sv $(CURDIR)/dv/unit/fpu/tb_fpu_fma.cpp

.PHONY: test-fpu-fma
test-fpu-fma: $(FPU_BUILD)/Vtb_fpu_fma
	$(FPU_BUILD)/Vtb_fpu_fma +seed=$(FPU_SEED) $(FPU_CASES)

# ncv_fpu with whole instructions, backpressure, kills and a reset. The
# fpu_unit_misc, fpu_unit_mixed and fpu_unit_divsqrt vectors come from
# gen_fpu_unit_cases.py.
FPU_UNIT_RTL := rtl/ncv_pkg.sv rtl/ncv_fpu_cvt_pkg.sv rtl/ncv_fpu_pkg.sv rtl/ncv_fpu_lzc.sv rtl/ncv_fpu_widen.sv \
                rtl/ncv_fpu_prep.sv $(filter-out rtl/ncv_fpu_lzc.sv,$(FPU_RTL)) \
                rtl/ncv_fpu_misc_rec7.sv rtl/ncv_fpu_misc_rsqrt7.sv rtl/ncv_fpu_misc_elem.sv \
                rtl/ncv_fpu_misc.sv rtl/ncv_fpu_cvt_slot.sv rtl/ncv_fpu_cvt.sv \
                rtl/ncv_fpu_divsqrt_prep.sv rtl/ncv_fpu_divsqrt_step.sv rtl/ncv_fpu_divsqrt_round.sv \
                rtl/ncv_fpu_divsqrt.sv rtl/ncv_fpu_result.sv rtl/ncv_fpu.sv
FPU_UNIT_CASES := $(sort $(wildcard dv/tests/cases/fpu_unit_*.txt))

# FPU_LANES sets Cfg.lanes of the unit under test. The one-lane unit runs
# the same sequences after the full one.
FPU_LANES         ?= 4
FPU_REDUCED_LANES := 1
FPU_UNIT_RUN       = $(FPU_BUILD)/unit$(1)/Vtb_fpu

$(FPU_BUILD)/unit%/Vtb_fpu: $(FPU_UNIT_RTL) dv/unit/fpu/tb_fpu.sv dv/unit/fpu/tb_fpu.cpp
	mkdir -p $(@D)/obj
	verilator --cc --exe --build -j 2 --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM --top-module tb_fpu \
	  -GLanes=$* -CFLAGS -DNCV_FPU_LANES=$* -Mdir $(@D)/obj -o ../Vtb_fpu \
	  $(FPU_UNIT_RTL) dv/unit/fpu/tb_fpu.sv $(CURDIR)/dv/unit/fpu/tb_fpu.cpp

define FPU_UNIT_RUNS
	$(call FPU_UNIT_RUN,$(1)) +seed=$(FPU_SEED) $(FPU_UNIT_CASES)
	$(call FPU_UNIT_RUN,$(1)) +seed=2 +ready=30 +kill=20 $(FPU_UNIT_CASES)
	$(call FPU_UNIT_RUN,$(1)) +seed=3 +ready=90 +reset_at=300 $(FPU_UNIT_CASES)
	$(call FPU_UNIT_RUN,$(1)) +seed=4 +ready=70 +kill=2 $(FPU_UNIT_CASES)
endef

.PHONY: test-fpu-unit test-fpu-unit-reduced test-fpu
test-fpu-unit: $(call FPU_UNIT_RUN,$(FPU_LANES)) $(call FPU_UNIT_RUN,$(FPU_REDUCED_LANES))
	$(call FPU_UNIT_RUNS,$(FPU_LANES))
	$(if $(filter $(FPU_LANES),$(FPU_REDUCED_LANES)),,$(call FPU_UNIT_RUNS,$(FPU_REDUCED_LANES)))

test-fpu-unit-reduced: $(call FPU_UNIT_RUN,$(FPU_REDUCED_LANES))
	$(call FPU_UNIT_RUNS,$(FPU_REDUCED_LANES))

# Compare, sign, class, estimate and convert lanes on their own
.PHONY: test-fpu-lanes
test-fpu-lanes:
	$(MAKE) -C dv/unit/fpu_misc test BUILD_DIR=$(abspath $(FPU_BUILD))/lanes

test-fpu: test-fpu-fma test-fpu-lanes test-fpu-unit

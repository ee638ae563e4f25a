# ============================================================================
# Makefile
# FP divide and square-root lane against SoftFloat and the model
# ============================================================================

ROOT      := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/unit/fpu_divsqrt
VERILATOR ?= verilator
CASES     := $(sort $(wildcard $(ROOT)/dv/tests/cases/fpu_divsqrt_*.txt))

SOURCES := $(ROOT)/rtl/ncv_pkg.sv \
           $(ROOT)/rtl/ncv_fpu_lzc.sv \
           $(ROOT)/rtl/ncv_fpu_divsqrt_prep.sv \
           $(ROOT)/rtl/ncv_fpu_divsqrt_step.sv \
           $(ROOT)/rtl/ncv_fpu_divsqrt_round.sv \
           $(ROOT)/rtl/ncv_fpu_divsqrt.sv \
           tb_fpu_divsqrt.sv

MODEL := $(ROOT)/dv/model/ncv_fp.cpp $(ROOT)/dv/model/ncv_fp.h

# The package leaves parameters unused. Assertions sample the asynchronous
# reset through disable iff.
VERILATOR_FLAGS := --cc --exe --build -j 2 -Wall --assert \
                   -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
                   --x-assign unique --x-initial unique -CFLAGS -O2 \
                   -CFLAGS -I$(ROOT)/dv/model

# SoftFloat vectors at full speed, then with gaps, backpressure and aborts,
# then with a reset in flight, then random operands against the reference
# model. The one-step build repeats the vectors and a shorter sweep.
STEPS2 := $(BUILD_DIR)/steps2/Vtb_fpu_divsqrt +steps=2
STEPS1 := $(BUILD_DIR)/steps1/Vtb_fpu_divsqrt +steps=1

.PHONY: test
test: $(BUILD_DIR)/steps1/Vtb_fpu_divsqrt $(BUILD_DIR)/steps2/Vtb_fpu_divsqrt
	$(STEPS2) +seed=1 +valid=100 +ready=100 $(CASES)
	$(STEPS2) +seed=2 +valid=60 +ready=50 +abort=20 $(CASES)
	$(STEPS2) +seed=3 +valid=90 +ready=90 +reset_at=5000 $(CASES)
	$(STEPS2) +seed=4 +valid=90 +ready=80 +abort=5 +random=50000
	$(STEPS1) +seed=5 +valid=80 +ready=70 +abort=10 $(CASES)
	$(STEPS1) +seed=6 +valid=90 +ready=90 +random=20000

$(BUILD_DIR)/steps%/Vtb_fpu_divsqrt: $(SOURCES) tb_fpu_divsqrt.cpp $(MODEL)
	mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_FLAGS) -GStepsPerCycle=$* --top-module tb_fpu_divsqrt \
	  --Mdir $(@D) -o Vtb_fpu_divsqrt \
	  $(SOURCES) $(abspath tb_fpu_divsqrt.cpp) $(ROOT)/dv/model/ncv_fp.cpp

# ============================================================================
# Makefile
# FP misc and conversion lane pipes against SoftFloat and the model
# ============================================================================

ROOT      := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/unit/fpu_misc
VERILATOR ?= verilator
CASES     := $(sort $(wildcard $(ROOT)/dv/tests/cases/fpu_misc_*.txt))

SOURCES := $(ROOT)/rtl/ncv_pkg.sv \
           $(ROOT)/rtl/ncv_fpu_cvt_pkg.sv \
           $(ROOT)/rtl/ncv_fpu_lzc.sv \
           $(ROOT)/rtl/ncv_fpu_misc_rec7.sv \
           $(ROOT)/rtl/ncv_fpu_misc_rsqrt7.sv \
           $(ROOT)/rtl/ncv_fpu_misc_elem.sv \
           $(ROOT)/rtl/ncv_fpu_misc.sv \
           $(ROOT)/rtl/ncv_fpu_cvt_slot.sv \
           $(ROOT)/rtl/ncv_fpu_cvt.sv \
           tb_fpu_misc.sv

# The package leaves parameters unused. Assertions sample the asynchronous
# reset through disable iff.
VERILATOR_FLAGS := --cc --exe --build -j 2 -Wall --assert \
                   -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
                   --x-assign unique --x-initial unique -CFLAGS -O2 \
                   -CFLAGS -I$(ROOT)/dv/model

# SoftFloat vectors at full speed, then with stalls and gaps, then with a
# reset in flight, and random operands against the reference model
.PHONY: test
test: $(BUILD_DIR)/Vtb_fpu_misc
	$< +seed=1 +enable=100 +valid=100 $(CASES)
	$< +seed=2 +enable=70 +valid=60 $(CASES)
	$< +seed=3 +enable=85 +valid=90 +reset_at=2000 $(CASES)
	$< +seed=4 +enable=90 +valid=90 +random=100000

MODEL := $(ROOT)/dv/model/ncv_fp.cpp $(ROOT)/dv/model/ncv_fp.h

$(BUILD_DIR)/Vtb_fpu_misc: $(SOURCES) tb_fpu_misc.cpp $(MODEL)
	mkdir -p $(BUILD_DIR)
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module tb_fpu_misc \
	  --Mdir $(BUILD_DIR) -o Vtb_fpu_misc \
	  $(SOURCES) $(abspath tb_fpu_misc.cpp) $(ROOT)/dv/model/ncv_fp.cpp

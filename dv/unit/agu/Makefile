# ============================================================================
# Makefile
# Address unit random test
# ============================================================================

ROOT      := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/unit/agu
VERILATOR ?= verilator
SEEDS     ?= 1 2 3 4
CYCLES    ?= 200000

SOURCES := $(ROOT)/rtl/ncv_pkg.sv \
           $(ROOT)/rtl/ncv_lsu_pkg.sv \
           $(ROOT)/rtl/ncv_agu_thermo.sv \
           $(ROOT)/rtl/ncv_agu_ffs.sv \
           $(ROOT)/rtl/ncv_agu_tlb.sv \
           $(ROOT)/rtl/ncv_agu_miss.sv \
           $(ROOT)/rtl/ncv_agu_mask.sv \
           $(ROOT)/rtl/ncv_agu_stride.sv \
           $(ROOT)/rtl/ncv_agu_run.sv \
           $(ROOT)/rtl/ncv_agu_chan.sv \
           $(ROOT)/rtl/ncv_agu_index.sv \
           $(ROOT)/rtl/ncv_agu.sv \
           ncv_agu_tb.sv

# The package and the flat test wrapper leave parameters and fields unused.
# Assertions sample the asynchronous reset through disable iff.
VERILATOR_FLAGS := --cc --exe --build -j 2 -Wall --assert \
                   -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-SYNCASYNCNET \
                   --x-assign unique --x-initial unique -CFLAGS -O2

# REDUCED sets the TLB entries and miss slots of a reduced unit, which runs
# the same seeds after the full unit. Its objects sit one folder down,
# because the generated make files search the folder above for objects.
REDUCED     := 4 1
REDUCED_DIR := $(BUILD_DIR)/reduced
TLB_PARAMS   = -GTlbEntries=$(word 1,$(1)) -GTlbMisses=$(word 2,$(1)) \
               -CFLAGS -DNCV_AGU_TLB_MISSES=$(word 2,$(1))

.PHONY: test test-full test-reduced
test: test-full test-reduced

test-full: $(BUILD_DIR)/Vncv_agu_tb
	@for seed in $(SEEDS); do $< $$seed $(CYCLES) || exit 1; done

test-reduced: $(REDUCED_DIR)/Vncv_agu_tb
	@for seed in $(SEEDS); do $< $$seed $(CYCLES) || exit 1; done

$(BUILD_DIR)/Vncv_agu_tb: $(SOURCES) ncv_agu_test.cpp
	mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module ncv_agu_tb \
	  --Mdir $(@D) -o Vncv_agu_tb \
	  $(SOURCES) $(abspath ncv_agu_test.cpp)

$(REDUCED_DIR)/Vncv_agu_tb: $(SOURCES) ncv_agu_test.cpp
	mkdir -p $(@D)/obj
	$(VERILATOR) $(VERILATOR_FLAGS) $(call TLB_PARAMS,$(REDUCED)) --top-module ncv_agu_tb \
	  --Mdir $(@D)/obj -o ../Vncv_agu_tb \
	  $(SOURCES) $(abspath ncv_agu_test.cpp)

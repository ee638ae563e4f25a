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

.PHONY: test
test: $(BUILD_DIR)/Vncv_agu_tb
	@for seed in $(SEEDS); do $< $$seed $(CYCLES) || exit 1; done

$(BUILD_DIR)/Vncv_agu_tb: $(SOURCES) ncv_agu_test.cpp
	mkdir -p $(BUILD_DIR)
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module ncv_agu_tb \
	  --Mdir $(BUILD_DIR) -o Vncv_agu_tb \
	  $(SOURCES) $(abspath ncv_agu_test.cpp)

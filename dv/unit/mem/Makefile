# ============================================================================
# Makefile
# Memory path unit tests
# ============================================================================

ROOT      := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/unit/mem
VERILATOR ?= verilator
BENCHES   := rd_ids wr_ids

COMMON := $(ROOT)/rtl/ncv_pkg.sv \
          $(ROOT)/rtl/ncv_mem_wdog.sv

# The shared package holds parameters of every unit, most unused here. The
# assertions sample rst_ni synchronously by design.
VFLAGS := --binary -j 2 -Wall -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET --assert --timing

.PHONY: test
test: $(foreach bench,$(BENCHES),$(BUILD_DIR)/$(bench)/Vtb)
	set -e; for bench in $(BENCHES); do \
	  $(BUILD_DIR)/$$bench/Vtb | tee $(BUILD_DIR)/$$bench.log; \
	  grep -q "^PASS ncv_mem_$$bench" $(BUILD_DIR)/$$bench.log; \
	done

$(BUILD_DIR)/%/Vtb: $(COMMON) $(ROOT)/rtl/ncv_mem_%.sv ncv_mem_%_tb.sv
	mkdir -p $(BUILD_DIR)/$*
	$(VERILATOR) $(VFLAGS) --top-module ncv_mem_$*_tb --Mdir $(BUILD_DIR)/$* -o Vtb $^

# ============================================================================
# Makefile
# RAS register block unit test
# ============================================================================

ROOT      := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/unit/ras
VERILATOR ?= verilator

SOURCES := $(ROOT)/rtl/ncv_pkg.sv \
           $(ROOT)/rtl/ncv_ras.sv \
           ncv_ras_tb.sv

# rst_ni resets the flops and disables the assertions (SYNCASYNCNET), and
# the unit uses few of the ncv_pkg constants (UNUSEDPARAM).
LINT_WAIVERS := -Wno-SYNCASYNCNET -Wno-UNUSEDPARAM

.PHONY: test
test: $(BUILD_DIR)/Vncv_ras_tb
	$(BUILD_DIR)/Vncv_ras_tb

$(BUILD_DIR)/Vncv_ras_tb: $(SOURCES) ncv_ras_test.cpp $(ROOT)/sw/ncv_ras_regs.h
	mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 2 -Wall $(LINT_WAIVERS) --assert \
	  -CFLAGS -I$(ROOT)/sw \
	  --top-module ncv_ras_tb --Mdir $(BUILD_DIR) -o Vncv_ras_tb \
	  $(SOURCES) $(abspath ncv_ras_test.cpp)

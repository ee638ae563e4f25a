# ============================================================================
# Makefile
# RAM wrapper unit test
# ============================================================================

ROOT      := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/unit/ram
VERILATOR ?= verilator

SOURCES := $(ROOT)/rtl/macros/fakeregfile_32x46.sv \
           $(ROOT)/rtl/macros/fakeregfile_64x64.sv \
           $(ROOT)/rtl/macros/fakeregfile_128x64.sv \
           $(ROOT)/rtl/ncv_ram_1r1w.sv \
           ncv_ram_tb.sv

.PHONY: test
test: $(BUILD_DIR)/Vncv_ram_tb
	$(BUILD_DIR)/Vncv_ram_tb

$(BUILD_DIR)/Vncv_ram_tb: $(SOURCES) ncv_ram_test.cpp
	mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 2 -Wall --assert --vpi \
	  --top-module ncv_ram_tb --Mdir $(BUILD_DIR) -o Vncv_ram_tb \
	  $(SOURCES) $(abspath ncv_ram_test.cpp)

# ============================================================================
# Makefile
# Dispatch decode and front-end unit test
# ============================================================================

ROOT      := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/unit/dispatch
VERILATOR ?= verilator

SOURCES := $(ROOT)/rtl/ncv_pkg.sv \
           $(ROOT)/rtl/ncv_dispatch_pkg.sv \
           $(ROOT)/rtl/ncv_dispatch_skid.sv \
           $(ROOT)/rtl/ncv_dispatch_table.sv \
           $(ROOT)/rtl/ncv_dispatch_decode.sv \
           $(ROOT)/rtl/ncv_dispatch_legal.sv \
           $(ROOT)/rtl/ncv_dispatch.sv \
           ncv_dispatch_tb.sv

.PHONY: test
test: $(BUILD_DIR)/Vncv_dispatch_tb
	$(BUILD_DIR)/Vncv_dispatch_tb

# The shared package holds parameters of every unit, most unused here
$(BUILD_DIR)/Vncv_dispatch_tb: $(SOURCES) ncv_dispatch_test.cpp
	mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 2 -Wall -Wno-UNUSEDPARAM --assert \
	  --top-module ncv_dispatch_tb --Mdir $(BUILD_DIR) -o Vncv_dispatch_tb \
	  $(SOURCES) $(abspath ncv_dispatch_test.cpp)

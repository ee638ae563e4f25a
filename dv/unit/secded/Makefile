# ============================================================================
# Makefile
# SECDED encoder and decoder unit test
# ============================================================================

ROOT      := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/unit/secded
VERILATOR ?= verilator

SOURCES := $(ROOT)/rtl/ncv_secded_pkg.sv \
           $(ROOT)/rtl/ncv_secded_enc.sv \
           $(ROOT)/rtl/ncv_secded_dec.sv \
           ncv_secded_tb.sv

.PHONY: test
test: $(BUILD_DIR)/Vncv_secded_tb
	$(BUILD_DIR)/Vncv_secded_tb

$(BUILD_DIR)/Vncv_secded_tb: $(SOURCES) ncv_secded_test.cpp
	mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 2 -Wall --assert \
	  --top-module ncv_secded_tb --Mdir $(BUILD_DIR) -o Vncv_secded_tb \
	  $(SOURCES) $(abspath ncv_secded_test.cpp)

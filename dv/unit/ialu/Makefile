# ============================================================================
# Makefile
# Lane tests of the integer unit
# ============================================================================

REPO   ?= $(abspath ../../..)
IALU_BUILD ?= $(REPO)/build/ialu
RTL    := $(REPO)/rtl
JOBS   ?= 2

VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
                   -CFLAGS "-O1 -std=c++17" --x-assign unique --x-initial unique

COMMON := $(RTL)/ncv_pkg.sv $(RTL)/ncv_ialu_pkg.sv $(RTL)/ncv_ialu_addsub.sv

LANES  := alu_lane mul_lane div_lane

SOURCES_alu_lane := $(COMMON) $(RTL)/ncv_ialu_shift.sv $(RTL)/ncv_ialu_alu_lane.sv
SOURCES_mul_lane := $(COMMON) $(RTL)/ncv_ialu_mul_lane.sv
SOURCES_div_lane := $(COMMON) $(RTL)/ncv_ialu_div_lane.sv

.PHONY: test $(LANES)

test: $(LANES)

$(LANES): %: $(IALU_BUILD)/%/Vncv_ialu_%
	$(IALU_BUILD)/$*/Vncv_ialu_$*

$(IALU_BUILD)/%/Vncv_ialu_%: %_test.cpp lane_common.h $(RTL)/ncv_pkg.sv $(RTL)/ncv_ialu_*.sv
	mkdir -p $(IALU_BUILD)
	verilator $(VERILATOR_FLAGS) --top-module ncv_ialu_$* -Mdir $(IALU_BUILD)/$* \
	  -o Vncv_ialu_$* $(SOURCES_$*) $(abspath $<) > $(IALU_BUILD)/$*.log 2>&1 \
	  || (cat $(IALU_BUILD)/$*.log; exit 1)

# ----------------------------------------------------------------------------
# Unit test at the beat ports
# ----------------------------------------------------------------------------

UNIT_SOURCES := $(RTL)/ncv_pkg.sv $(RTL)/ncv_ialu_pkg.sv $(RTL)/ncv_ialu_addsub.sv \
                $(RTL)/ncv_ialu_shift.sv $(RTL)/ncv_ialu_alu_lane.sv $(RTL)/ncv_ialu_mul_lane.sv \
                $(RTL)/ncv_ialu_mul_slice.sv $(RTL)/ncv_ialu_div_lane.sv $(RTL)/ncv_ialu_wbq.sv \
                $(RTL)/ncv_ialu_alu_pipe.sv $(RTL)/ncv_ialu_mul_pipe.sv $(RTL)/ncv_ialu.sv ialu_tb.sv

.PHONY: unit

test: unit

unit: $(IALU_BUILD)/unit/Vialu_tb
	$(IALU_BUILD)/unit/Vialu_tb 3000
	$(IALU_BUILD)/unit/Vialu_tb 3000 --flush
	$(IALU_BUILD)/unit/Vialu_tb 3000 --poison

$(IALU_BUILD)/unit/Vialu_tb: ialu_test.cpp ialu_model.h lane_common.h ialu_tb.sv $(RTL)/ncv_pkg.sv \
                             $(RTL)/ncv_ialu*.sv
	mkdir -p $(IALU_BUILD)
	verilator $(VERILATOR_FLAGS) -Wno-UNUSEDSIGNAL --top-module ialu_tb -Mdir $(IALU_BUILD)/unit \
	  -o Vialu_tb $(UNIT_SOURCES) $(abspath $<) > $(IALU_BUILD)/unit.log 2>&1 \
	  || (cat $(IALU_BUILD)/unit.log; exit 1)

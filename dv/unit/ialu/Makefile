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

# The reduced unit folds each beat over REDUCED_LANES lanes
REDUCED_LANES ?= 1

.PHONY: unit unit-reduced

test: unit unit-reduced

unit: $(IALU_BUILD)/unit/Vialu_tb
	$< 3000
	$< 3000 --flush
	$< 3000 --poison

unit-reduced: $(IALU_BUILD)/unit_lanes$(REDUCED_LANES)/Vialu_tb
	$< 3000
	$< 3000 --flush
	$< 3000 --poison

UNIT_DEPS := ialu_test.cpp ialu_model.h lane_common.h ialu_tb.sv $(RTL)/ncv_pkg.sv $(RTL)/ncv_ialu*.sv

define build_unit
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) $(1) --top-module ialu_tb -Mdir $(@D) \
	  -o Vialu_tb $(UNIT_SOURCES) $(abspath $<) > $(@D).log 2>&1 || (cat $(@D).log; exit 1)
endef

$(IALU_BUILD)/unit/Vialu_tb: $(UNIT_DEPS)
	$(call build_unit,)

$(IALU_BUILD)/unit_lanes%/Vialu_tb: $(UNIT_DEPS)
	$(call build_unit,-GLanes=$*)

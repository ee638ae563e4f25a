# ============================================================================
# Makefile
# Rename and ROB unit random tests
# ============================================================================

ROOT      := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/unit/rename
VERILATOR ?= verilator
SEEDS     ?= 1 2 3 4
CYCLES    ?= 200000

RENAME_SOURCES := $(ROOT)/rtl/ncv_pkg.sv \
                  $(ROOT)/rtl/ncv_rename_freelist.sv \
                  $(ROOT)/rtl/ncv_rename.sv \
                  ncv_rename_tb.sv

ROB_SOURCES := $(ROOT)/rtl/ncv_pkg.sv \
               $(ROOT)/rtl/ncv_rob.sv \
               ncv_rob_tb.sv

# The package and the flat test wrappers leave parameters and fields unused.
# Assertions sample the asynchronous reset through disable iff.
VERILATOR_FLAGS := --cc --exe --build -j 2 -Wall --assert \
                   -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-SYNCASYNCNET \
                   --x-assign unique --x-initial unique -CFLAGS -O2

.PHONY: test rename rob
test: rename rob

rename: $(BUILD_DIR)/rename/Vncv_rename_tb
	@for seed in $(SEEDS); do $< $$seed $(CYCLES) || exit 1; done

rob: $(BUILD_DIR)/rob/Vncv_rob_tb
	@for seed in $(SEEDS); do $< $$seed $(CYCLES) || exit 1; done

$(BUILD_DIR)/rename/Vncv_rename_tb: $(RENAME_SOURCES) ncv_rename_test.cpp
	mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module ncv_rename_tb \
	  --Mdir $(BUILD_DIR)/rename -o Vncv_rename_tb \
	  $(RENAME_SOURCES) $(abspath ncv_rename_test.cpp)

$(BUILD_DIR)/rob/Vncv_rob_tb: $(ROB_SOURCES) ncv_rob_test.cpp
	mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module ncv_rob_tb \
	  --Mdir $(BUILD_DIR)/rob -o Vncv_rob_tb \
	  $(ROB_SOURCES) $(abspath ncv_rob_test.cpp)

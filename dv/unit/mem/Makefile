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

MEM_SOURCES := $(ROOT)/rtl/ncv_pkg.sv \
               $(ROOT)/rtl/ncv_lsu_pkg.sv \
               $(ROOT)/rtl/ncv_secded_pkg.sv \
               $(ROOT)/rtl/ncv_mem_pkg.sv \
               $(ROOT)/rtl/ncv_secded_enc.sv \
               $(ROOT)/rtl/ncv_secded_dec.sv \
               $(ROOT)/rtl/macros/fakeregfile_32x46.sv \
               $(ROOT)/rtl/macros/fakeregfile_64x64.sv \
               $(ROOT)/rtl/macros/fakeregfile_128x64.sv \
               $(ROOT)/rtl/ncv_ram_1r1w.sv \
               $(ROOT)/rtl/ncv_fifo.sv \
               $(ROOT)/rtl/ncv_mem_wdog.sv \
               $(ROOT)/rtl/ncv_mem_rd_ids.sv \
               $(ROOT)/rtl/ncv_mem_wr_ids.sv \
               $(ROOT)/rtl/ncv_mem_rdeng.sv \
               $(ROOT)/rtl/ncv_mem_ldindex.sv \
               $(ROOT)/rtl/ncv_mem_ldgather.sv \
               $(ROOT)/rtl/ncv_mem_ldwb.sv \
               $(ROOT)/rtl/ncv_mem_ldold.sv \
               $(ROOT)/rtl/ncv_mem_ldtable.sv \
               $(ROOT)/rtl/ncv_mem_readout.sv \
               $(ROOT)/rtl/ncv_mem_staq.sv \
               $(ROOT)/rtl/ncv_mem_stq.sv \
               $(ROOT)/rtl/ncv_mem_wr_track.sv \
               $(ROOT)/rtl/ncv_mem_wwalk.sv \
               $(ROOT)/rtl/ncv_mem_wreng.sv \
               $(ROOT)/rtl/ncv_mem.sv \
               ncv_mem_tb.sv

# The shared package holds parameters of every unit, most unused here. The
# assertions sample rst_ni synchronously by design.
VFLAGS := --binary -j 2 -Wall -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET --assert --timing

# The engine bench runs again on the reduced configuration for layout,
# NCV_REDUCE="rob_entries:8 read_ids:8 write_ids:4 store_beats:32". Its
# build waits until the default run has passed, so a failing run ends the
# test without it.
REDUCED := -GCfgRobEntries=8 -GCfgReadIds=8 -GCfgWriteIds=4 -GCfgStoreBeats=32

.PHONY: test
test: $(foreach bench,$(BENCHES),$(BUILD_DIR)/$(bench)/Vtb) $(BUILD_DIR)/mem/Vtb
	set -e; for bench in $(BENCHES); do \
	  $(BUILD_DIR)/$$bench/Vtb | tee $(BUILD_DIR)/$$bench.log; \
	  grep -q "^PASS ncv_mem_$$bench" $(BUILD_DIR)/$$bench.log; \
	done
	$(BUILD_DIR)/mem/Vtb | tee $(BUILD_DIR)/mem.log
	grep -q "^PASS ncv_mem$$" $(BUILD_DIR)/mem.log
	$(MAKE) --no-print-directory $(BUILD_DIR)/mem_reduced/Vtb
	$(BUILD_DIR)/mem_reduced/Vtb | tee $(BUILD_DIR)/mem_reduced.log
	grep -q "^PASS ncv_mem$$" $(BUILD_DIR)/mem_reduced.log

# The memory and VRF models in the testbench update their own records with
# blocking assignments inside clocked blocks, and read only the fields of the
# port structs that they check.
TB_FLAGS := -Wno-BLKSEQ -Wno-UNUSEDSIGNAL

$(BUILD_DIR)/mem/Vtb: $(MEM_SOURCES)
	mkdir -p $(BUILD_DIR)/mem
	$(VERILATOR) $(VFLAGS) $(TB_FLAGS) --top-module ncv_mem_tb --Mdir $(BUILD_DIR)/mem -o Vtb $^

$(BUILD_DIR)/mem_reduced/Vtb: $(MEM_SOURCES)
	mkdir -p $(BUILD_DIR)/mem_reduced
	$(VERILATOR) $(VFLAGS) $(TB_FLAGS) $(REDUCED) --top-module ncv_mem_tb \
	  --Mdir $(BUILD_DIR)/mem_reduced -o Vtb $^

$(BUILD_DIR)/%/Vtb: $(COMMON) $(ROOT)/rtl/ncv_mem_%.sv ncv_mem_%_tb.sv
	mkdir -p $(BUILD_DIR)/$*
	$(VERILATOR) $(VFLAGS) --top-module ncv_mem_$*_tb --Mdir $(BUILD_DIR)/$* -o Vtb $^

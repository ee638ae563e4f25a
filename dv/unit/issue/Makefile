# ============================================================================
# Makefile
# Issue unit random test
# ============================================================================

ROOT      := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/issue/tb
VERILATOR ?= verilator
SEEDS     ?= 1 2 3 4 5 6
INSTRS    ?= 3000

SOURCES := $(ROOT)/rtl/ncv_pkg.sv \
           $(ROOT)/rtl/ncv_issue_pkg.sv \
           $(ROOT)/rtl/ncv_issue_fifo.sv \
           $(ROOT)/rtl/ncv_issue_scoreboard.sv \
           $(ROOT)/rtl/ncv_issue_queue.sv \
           $(ROOT)/rtl/ncv_issue_payload.sv \
           $(ROOT)/rtl/ncv_issue_seq.sv \
           $(ROOT)/rtl/ncv_issue_store_seq.sv \
           $(ROOT)/rtl/ncv_issue.sv \
           tb_issue.sv

# The testbench models use int arithmetic, blocking assignments and only
# some fields of the shared structs
LINT_WAIVERS := -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-SYNCASYNCNET -Wno-WIDTHEXPAND \
                -Wno-WIDTHTRUNC -Wno-BLKSEQ -Wno-DECLFILENAME

.PHONY: test
test: $(BUILD_DIR)/Vtb_issue $(BUILD_DIR)/chain/Vtb_issue_chain
	@$(BUILD_DIR)/chain/Vtb_issue_chain || exit 1
	@for seed in $(SEEDS); do \
	  $(BUILD_DIR)/Vtb_issue +seed=$$seed +instrs=$(INSTRS) || exit 1; \
	done
	@$(BUILD_DIR)/Vtb_issue +seed=11 +instrs=$(INSTRS) +flush_rate=20 +ready_rate=50 || exit 1
	@$(BUILD_DIR)/Vtb_issue +seed=12 +instrs=$(INSTRS) +flush_rate=0 +ready_rate=100 +long_load_rate=0 || exit 1
	@for regs in 1 2 8; do \
	  $(BUILD_DIR)/Vtb_issue +seed=13 +instrs=400 +stream_regs=$$regs +flush_rate=0 +ready_rate=100 \
	    +grant_rate=100 +min_permille=990 || exit 1; \
	done

$(BUILD_DIR)/Vtb_issue: $(SOURCES)
	mkdir -p $(BUILD_DIR)
	$(VERILATOR) --binary --timing -j 2 -Wall $(LINT_WAIVERS) --assert \
	  --x-assign unique --x-initial unique \
	  -CFLAGS -O1 --top-module tb_issue --Mdir $(BUILD_DIR) -o Vtb_issue $(SOURCES) \
	  > $(BUILD_DIR)/build.log 2>&1 || (cat $(BUILD_DIR)/build.log; exit 1)

# Directed case: chained consumers behind a held load
$(BUILD_DIR)/chain/Vtb_issue_chain: $(filter-out tb_issue.sv,$(SOURCES)) tb_issue_chain.sv
	mkdir -p $(@D)
	$(VERILATOR) --binary --timing -j 2 --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_issue_chain --Mdir $(@D) -o Vtb_issue_chain \
	  $(filter-out tb_issue.sv,$(SOURCES)) tb_issue_chain.sv \
	  > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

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

# REDUCED sets queue entries, stream beats and sequencer slots of the
# reduced unit of the layout (syn/README.rst section 5), which runs the same
# sequences after the full unit. Two-beat streams leave no room for one
# source of an add to lead the other on their shared bank, so the reduced
# unit forms one element group in about two cycles and its stream runs ask
# for 450 beats per 1000 cycles. Its objects sit one folder down, because
# the generated make files search the folder above for objects.
REDUCED         := 2 2 2
REDUCED_PERMILLE = 450
REDUCED_DIR     := $(BUILD_DIR)/reduced
SIZE_PARAMS      = -GEntries=$(word 1,$(1)) -GStreamBeats=$(word 2,$(1)) \
                   -GSequencerSlots=$(word 3,$(1))

define ISSUE_RUNS
	@$(1)/chain/Vtb_issue_chain || exit 1
	@for seed in $(SEEDS); do \
	  $(1)/Vtb_issue +seed=$$seed +instrs=$(INSTRS) || exit 1; \
	done
	@$(1)/Vtb_issue +seed=11 +instrs=$(INSTRS) +flush_rate=20 +ready_rate=50 || exit 1
	@$(1)/Vtb_issue +seed=12 +instrs=$(INSTRS) +flush_rate=0 +ready_rate=100 +long_load_rate=0 || exit 1
	@for regs in 1 2 8; do \
	  $(1)/Vtb_issue +seed=13 +instrs=400 +stream_regs=$$regs +flush_rate=0 +ready_rate=100 \
	    +grant_rate=100 +min_permille=$(2) || exit 1; \
	done
endef

.PHONY: test test-full test-reduced
test: test-full test-reduced

test-full: $(BUILD_DIR)/Vtb_issue $(BUILD_DIR)/chain/Vtb_issue_chain
	$(call ISSUE_RUNS,$(BUILD_DIR),990)

test-reduced: $(REDUCED_DIR)/Vtb_issue $(REDUCED_DIR)/chain/Vtb_issue_chain
	$(call ISSUE_RUNS,$(REDUCED_DIR),$(REDUCED_PERMILLE))

$(BUILD_DIR)/Vtb_issue: $(SOURCES)
	mkdir -p $(@D)
	$(VERILATOR) --binary --timing -j 2 -Wall $(LINT_WAIVERS) --assert \
	  --x-assign unique --x-initial unique \
	  -CFLAGS -O1 --top-module tb_issue --Mdir $(@D) -o Vtb_issue $(SOURCES) \
	  > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

$(REDUCED_DIR)/Vtb_issue: $(SOURCES)
	mkdir -p $(@D)/obj
	$(VERILATOR) --binary --timing -j 2 -Wall $(LINT_WAIVERS) --assert \
	  --x-assign unique --x-initial unique $(call SIZE_PARAMS,$(REDUCED)) \
	  -CFLAGS -O1 --top-module tb_issue --Mdir $(@D)/obj -o ../Vtb_issue $(SOURCES) \
	  > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

# Directed case: chained consumers behind a held load
$(BUILD_DIR)/chain/Vtb_issue_chain: $(filter-out tb_issue.sv,$(SOURCES)) tb_issue_chain.sv
	mkdir -p $(@D)
	$(VERILATOR) --binary --timing -j 2 --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_issue_chain --Mdir $(@D) -o Vtb_issue_chain \
	  $(filter-out tb_issue.sv,$(SOURCES)) tb_issue_chain.sv \
	  > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

$(REDUCED_DIR)/chain/Vtb_issue_chain: $(filter-out tb_issue.sv,$(SOURCES)) tb_issue_chain.sv
	mkdir -p $(@D)
	$(VERILATOR) --binary --timing -j 2 --assert -Wno-fatal -Wno-lint -Wno-style \
	  $(call SIZE_PARAMS,$(REDUCED)) --top-module tb_issue_chain --Mdir $(@D) -o Vtb_issue_chain \
	  $(filter-out tb_issue.sv,$(SOURCES)) tb_issue_chain.sv \
	  > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

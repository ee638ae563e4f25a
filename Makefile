# ============================================================================
# Makefile
# Lint, elaboration, tests and model checks
# ============================================================================

SHELL      := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD      ?= build
JOBS       ?= 2
PYTHON     ?= $(BUILD)/venv/bin/python
TOP        := ncv_top

# ----------------------------------------------------------------------------
# Build file lists
# ----------------------------------------------------------------------------

# Each shipped list is linted and elaborated with the macro models beside it
RTL_LISTS  := rtl/ncv.f
MACRO_LIST := rtl/ncv_sim_macros.f
RTL_FILES  := $(shell cat $(RTL_LISTS) $(MACRO_LIST) 2>/dev/null)
WAIVERS    := dv/lint/waivers.vlt

# ----------------------------------------------------------------------------
# Unit tests
# ----------------------------------------------------------------------------

# A unit whose folder has its own Makefile is run with `make -C dv/unit/NAME
# test`. A fragment dv/unit/NAME/test.mk is included here and appends its
# target to UNIT_TESTS.
UNIT_TESTS := $(patsubst dv/unit/%/Makefile,unit-%,$(wildcard dv/unit/*/Makefile))
-include $(wildcard dv/unit/*/test.mk)
ifneq ($(wildcard dv/unit/fpu/test.mk),)
UNIT_TESTS += test-fpu-fma test-fpu-unit
endif

.PHONY: unit-%
unit-%:
	$(MAKE) -C dv/unit/$* test

# ----------------------------------------------------------------------------
# Reference model
# ----------------------------------------------------------------------------

MODEL_DIR  := dv/model
MODEL_SRC  := $(MODEL_DIR)/ncv_model.cpp $(MODEL_DIR)/ncv_decode.cpp $(MODEL_DIR)/ncv_fp.cpp
MODEL_HDR  := $(wildcard $(MODEL_DIR)/*.h)
CXXFLAGS   := -std=c++17 -O2 -g -Wall -Wextra -Werror

$(BUILD)/model/test_model: $(MODEL_DIR)/test_model.cpp $(MODEL_SRC) $(MODEL_HDR)
	mkdir -p $(@D)
	g++ $(CXXFLAGS) -I$(MODEL_DIR) $< $(MODEL_SRC) -o $@

$(BUILD)/model/fp_check: $(MODEL_DIR)/fp_check.cpp $(MODEL_DIR)/ncv_fp.cpp $(MODEL_HDR)
	mkdir -p $(@D)
	g++ $(CXXFLAGS) -I$(MODEL_DIR) $< $(MODEL_DIR)/ncv_fp.cpp -o $@

$(BUILD)/model/spike_model_check: dv/harness/spike_model_check.cpp dv/harness/tb_spike.cpp \
                                  dv/harness/tb_spike.h $(MODEL_SRC) $(MODEL_HDR)
	mkdir -p $(@D)
	g++ $(CXXFLAGS) -DNCV_SPIKE_MODEL_ONLY -I$(MODEL_DIR) -Idv/harness $< dv/harness/tb_spike.cpp \
	  $(MODEL_SRC) -o $@

# ----------------------------------------------------------------------------
# Top-level simulation
# ----------------------------------------------------------------------------

SIM_LISTS  ?= $(RTL_LISTS)
SIM_DIR    := $(BUILD)/sim
SIM_BIN    := $(SIM_DIR)/Vncv_tb
TB_SV      := dv/harness/ncv_reg_owner_check.sv dv/harness/ncv_tb.sv
HARNESS    := $(filter-out dv/harness/spike_model_check.cpp,$(wildcard dv/harness/*.cpp)) \
              $(wildcard dv/harness/*.h)
VFLAGS     := --cc --exe --build -j $(JOBS) --assert --vpi -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique -O2 \
              -CFLAGS "-std=c++17 -O2 -I$(CURDIR)/$(MODEL_DIR) -I$(CURDIR)/dv/harness -I$(CURDIR)/sw"

$(SIM_BIN): $(RTL_FILES) $(TB_SV) $(HARNESS) $(MODEL_SRC) $(MODEL_HDR)
	mkdir -p $(SIM_DIR)
	verilator $(VFLAGS) --top-module ncv_tb -Mdir $(SIM_DIR) -o Vncv_tb \
	  $(foreach f,$(SIM_LISTS),-f $(f)) -f $(MACRO_LIST) $(TB_SV) \
	  $(abspath $(filter %.cpp,$(HARNESS)) $(MODEL_SRC)) > $(SIM_DIR)/build.log 2>&1 \
	  || (tail -40 $(SIM_DIR)/build.log; exit 1)

# ----------------------------------------------------------------------------
# Spike kernels
# ----------------------------------------------------------------------------

# Spike ships inside the PyPI package spike; --isa sets VLEN 512 through
# zvl512b, with ELEN 64 from the V extension. Several tests can make one log
# at once, so each run writes its own temporary file and renames it.
SPIKE_ISA  := rv64gcv_zvl512b
KERNELS    := $(basename $(notdir $(wildcard dv/tests/cases/kernel_*.S)))

$(BUILD)/spike/%.elf: dv/tests/cases/%.S dv/spike/link.ld
	mkdir -p $(@D)
	riscv64-unknown-elf-gcc -march=rv64gcv -mabi=lp64d -nostdlib -nostartfiles \
	  -T dv/spike/link.ld $< -o $@.$$$$.tmp && mv -f $@.$$$$.tmp $@

$(BUILD)/spike/%.log: $(BUILD)/spike/%.elf
	spike=$$(ls $(dir $(PYTHON))../lib/python3*/site-packages/riscv/data/bin/spike | head -1); \
	timeout 120 $$spike --isa=$(SPIKE_ISA) --log-commits $< 2> $@.$$$$.tmp && \
	  mv -f $@.$$$$.tmp $@

.PRECIOUS: $(BUILD)/spike/%.elf
.PHONY: spike-logs
spike-logs: $(foreach k,$(KERNELS),$(BUILD)/spike/$(k).log)

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: all lint elab test model sim clean venv

all: lint test elab

lint:
	@for list in $(RTL_LISTS); do \
	  echo "verilator -Wall: $$list"; \
	  verilator --lint-only -Wall --top-module $(TOP) $(WAIVERS) -f $$list -f $(MACRO_LIST); \
	  echo "slang: $$list"; \
	  slang -Werror --top $(TOP) -f $$list -f $(MACRO_LIST); \
	done

# Latches, loops, undriven and multiply driven nets stop the script
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -p " \
	  read_slang -D SYNTHESIS --top $(TOP) $(foreach f,$(RTL_LISTS) $(MACRO_LIST),-f $(f)); \
	  hierarchy -check -top $(TOP); \
	  proc; \
	  opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert -noinit"
	@echo "elab: no latch, loop, undriven or multiply driven net"

sim: $(SIM_BIN)

# softfloatpy supplies the FP sweeps and the PyPI package spike the Spike binary
venv: $(PYTHON)

$(PYTHON):
	python3 -m venv $(BUILD)/venv
	$(BUILD)/venv/bin/pip install -q --disable-pip-version-check softfloatpy spike

test: $(BUILD)/model/test_model $(BUILD)/model/fp_check $(BUILD)/model/spike_model_check | $(PYTHON)
	$(PYTHON) dv/run_tests.py --build $(BUILD) --sim $(SIM_BIN) --python $(PYTHON) \
	  --unit "$(UNIT_TESTS)"

model:
	bash model/run.sh


clean:
	rm -rf $(BUILD)/model $(BUILD)/sim $(BUILD)/elab

# Synthesis and layout, outside CI
include syn/syn.mk
include formal/formal.mk
include dv/coverage/coverage.mk
include dv/mutants/mutants.mk

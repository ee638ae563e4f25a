# ============================================================================
# coverage.mk
# Line and branch coverage of the RTL
# ============================================================================

# ----------------------------------------------------------------------------
# Instrumented simulator
# ----------------------------------------------------------------------------

COV_DIR     := $(BUILD)/coverage
COV_SIM     := $(COV_DIR)/sim/Vncv_tb
COV_JOBS    ?= 4
COV_SOURCES := dv/coverage/ncv_cov_dump.sv dv/coverage/ncv_cov_dump.cpp

# Same flags as the plain simulator, except that the slow (construction) files
# are compiled at -O0. They register every coverage point, and at -O2 GCC took
# more than twenty minutes on one of them.
COV_VFLAGS  := $(subst -std=c++17 -O2,-std=c++17,$(VFLAGS)) \
               -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2"

$(COV_SIM): $(RTL_FILES) $(TB_SV) $(HARNESS) $(MODEL_SRC) $(MODEL_HDR) $(COV_SOURCES)
	mkdir -p $(@D)
	verilator $(COV_VFLAGS) --coverage-line --top-module ncv_tb -Mdir $(@D) -o Vncv_tb \
	  $(foreach f,$(SIM_LISTS),-f $(f)) -f $(MACRO_LIST) $(TB_SV) \
	  dv/coverage/ncv_cov_dump.sv \
	  $(abspath $(filter %.cpp,$(HARNESS)) $(MODEL_SRC) dv/coverage/ncv_cov_dump.cpp) \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: coverage coverage-sim coverage-report

coverage-sim: $(COV_SIM)

coverage: $(COV_SIM) | $(PYTHON)
	$(PYTHON) dv/coverage/coverage.py --build $(BUILD) --sim $(COV_SIM) \
	  --python $(PYTHON) --jobs $(COV_JOBS)

# Report again from the coverage files of the last run
coverage-report:
	$(PYTHON) dv/coverage/coverage.py --build $(BUILD) --sim $(COV_SIM) \
	  --python $(PYTHON) --report-only

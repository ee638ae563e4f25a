# ============================================================================
# Makefile
# Random instruction test of the permutation unit
# ============================================================================

REPO       ?= $(abspath ../../..)
PERM_BUILD ?= $(REPO)/build/perm
RTL        := $(REPO)/rtl
JOBS       ?= 2

FADD_RTL := $(RTL)/ncv_pkg.sv $(RTL)/ncv_perm_pkg.sv $(RTL)/ncv_fpu_lzc.sv $(RTL)/ncv_fpu_widen.sv \
            $(RTL)/ncv_fpu_fma_round.sv $(RTL)/ncv_perm_fadd.sv $(RTL)/ncv_perm_fadd_beat.sv

SOURCES := $(FADD_RTL) $(RTL)/ncv_fifo.sv $(RTL)/ncv_perm_rdstream.sv $(RTL)/ncv_perm_jobs.sv $(RTL)/ncv_perm_read.sv \
           $(RTL)/ncv_perm_xbar.sv $(RTL)/ncv_perm_slide.sv $(RTL)/ncv_perm_redalu.sv $(RTL)/ncv_perm_reduce.sv $(RTL)/ncv_perm_mask.sv \
           $(RTL)/ncv_perm_iota.sv $(RTL)/ncv_perm_gather.sv $(RTL)/ncv_perm_fred.sv \
           $(RTL)/ncv_perm_red.sv $(RTL)/ncv_perm_dest.sv $(RTL)/ncv_perm_instr.sv $(RTL)/ncv_perm.sv \
           perm_model_pkg.sv perm_tb.sv

FADD_SOURCES := $(FADD_RTL) fadd_tb.sv
CASES        := $(REPO)/dv/tests/cases

VERILATOR_FLAGS := --binary --timing -j $(JOBS) --assert -Wall -Wno-fatal -Wno-UNUSEDSIGNAL \
                   -Wno-UNUSEDPARAM -CFLAGS "-O1 -std=c++17" --x-assign unique --x-initial unique

SIM      := $(PERM_BUILD)/Vperm_tb
FADD_SIM := $(PERM_BUILD)/fadd/Vfadd_tb

# REDUCED_LANES sets Cfg.lanes of the reduced unit built for layout, which
# runs the same sequences after the full one
REDUCED_LANES ?= 1
REDUCED_SIM   := $(PERM_BUILD)/lanes$(REDUCED_LANES)/Vperm_tb

# Each run is seeded, so a failure is reproduced by its plusargs
RUN_mask        := +ops=mask +seed=1 +count=2000
RUN_gather      := +ops=gather +seed=2 +count=2000
RUN_slide       := +ops=slide +seed=3 +count=1500
RUN_reduce      := +ops=reduce +seed=4 +count=1500
RUN_flush       := +ops=all +seed=5 +count=3000 +flush=10
RUN_gatherflush := +ops=gather +seed=7 +count=1500 +flush=30
RUN_slow        := +ops=all +seed=8 +count=1500 +grant=15 +ready=20
RUN_fullrate    := +ops=all +seed=6 +count=2000 +grant=100 +full_rate
RUN_fred        := +ops=fred +seed=9 +cases=$(CASES)
RUN_fredslow    := +ops=fred +seed=10 +cases=$(CASES) +grant=20 +ready=30 +flush=10

RUNS := mask gather slide reduce flush gatherflush slow fullrate fred fredslow

.PHONY: test test-reduced build run-fadd $(addprefix run-,$(RUNS)) $(addprefix run-reduced-,$(RUNS))

test: run-fadd $(addprefix run-,$(RUNS)) test-reduced

test-reduced: $(addprefix run-reduced-,$(RUNS))

build: $(SIM) $(REDUCED_SIM) $(FADD_SIM)

$(addprefix run-,$(RUNS)): run-%: $(SIM)
	$(SIM) $(RUN_$*)

$(addprefix run-reduced-,$(RUNS)): run-reduced-%: $(REDUCED_SIM)
	$(REDUCED_SIM) $(RUN_$*)

run-fadd: $(FADD_SIM)
	$(FADD_SIM) +cases=$(CASES)

$(FADD_SIM): $(FADD_SOURCES)
	mkdir -p $(PERM_BUILD)/fadd
	verilator $(VERILATOR_FLAGS) --top-module fadd_tb -Mdir $(PERM_BUILD)/fadd -o Vfadd_tb \
	  $(FADD_SOURCES) > $(PERM_BUILD)/fadd/build.log 2>&1 || (cat $(PERM_BUILD)/fadd/build.log; exit 1)

$(SIM): $(SOURCES)
	mkdir -p $(PERM_BUILD)
	verilator $(VERILATOR_FLAGS) --top-module perm_tb -Mdir $(PERM_BUILD) -o Vperm_tb \
	  $(SOURCES) > $(PERM_BUILD)/build.log 2>&1 || (cat $(PERM_BUILD)/build.log; exit 1)

$(REDUCED_SIM): $(SOURCES)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) --top-module perm_tb -GLanes=$(REDUCED_LANES) -Mdir $(@D) -o Vperm_tb \
	  $(SOURCES) > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

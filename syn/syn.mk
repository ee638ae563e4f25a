# ============================================================================
# syn.mk
# Synthesis, timing and layout on ASAP7
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

BUILD        ?= build
UNIT         ?= ncv_top
SYN_ROOT     ?= $(CURDIR)
SYN_BUILD    ?= $(abspath $(BUILD))/syn
SYN_WORK     := $(SYN_BUILD)/orfs

SYN_UNITS    := ncv_dispatch ncv_rename ncv_rob ncv_issue ncv_vrf ncv_ialu \
                ncv_fpu ncv_perm ncv_agu ncv_mem ncv_ras
PNR_UNITS    := ncv_ras ncv_rob ncv_agu ncv_mem ncv_rename ncv_dispatch \
                ncv_issue ncv_vrf ncv_perm ncv_ialu ncv_fpu

# Units past 40,000 cells are laid out on a reduced configuration
PNR_REDUCE_ncv_rob  := rob_entries:16
PNR_REDUCE_ncv_ialu := lanes:1
PNR_REDUCE_ncv_fpu  := lanes:1

# The resource sharing pass had not finished after 30 minutes in ncv_mem,
# after 40 minutes in ncv_perm and after 18 minutes in ncv_issue
SYN_ARGS_ncv_mem   := -noshare
SYN_ARGS_ncv_perm  := -noshare
SYN_ARGS_ncv_issue := -noshare

# The front end normally emits one module per instance, so the four lanes of
# ncv_ialu would each be mapped by ABC. With instance caching, instances of
# equal parameters share one module and are mapped once.
SLANG_ARGS_ncv_ialu := --disable-instance-caching=false

ORFS          = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
                DESIGN_CONFIG=$(SYN_ROOT)/syn/config.mk NCV_ROOT=$(SYN_ROOT) \
                WORK_HOME=$(SYN_WORK) UNIT=$(1) NCV_REDUCE="$(2)" \
                NCV_SYNTH_ARGS="$(SYN_ARGS_$(1))" NCV_SLANG_ARGS="$(SLANG_ARGS_$(1))" \
                NCV_GLUE_UNITS="$(3)"
FLOW_NAME     = $(1)$(if $(2),_reduced)
SYN_LOGS      = $(SYN_WORK)/logs/asap7/$(call FLOW_NAME,$(1),$(2))/base

# Source files of a unit with their hashes, written before each run so that
# the linked run can tell a netlist synthesized from other RTL
SYN_SOURCES   = bash $(SYN_ROOT)/syn/hier_report.sh --sources $(1) $(SYN_ROOT)

# ----------------------------------------------------------------------------
# Synthesis and timing
# ----------------------------------------------------------------------------

.PHONY: synth synth-units synth-hier synth-hier-top pnr pnr-unit syn-tools

syn-tools:
	@test -n "$${FLOW_HOME:-}" || { echo "syn: FLOW_HOME is not set" >&2; exit 1; }
	@for tool in yosys openroad sta; do \
	  command -v $$tool > /dev/null || { echo "syn: $$tool not found" >&2; exit 1; }; \
	done

synth: syn-tools
	mkdir -p $(SYN_BUILD)
	$(call SYN_SOURCES,$(UNIT)) > $(SYN_BUILD)/$(call FLOW_NAME,$(UNIT),$(NCV_REDUCE)).sources
	$(call ORFS,$(UNIT),$(NCV_REDUCE)) clean_synth
	$(call ORFS,$(UNIT),$(NCV_REDUCE)) synth
	bash $(SYN_ROOT)/syn/synth_report.sh $(UNIT) $(call FLOW_NAME,$(UNIT),$(NCV_REDUCE)) \
	  $(SYN_ROOT) $(SYN_WORK) '$(call ORFS,$(UNIT),$(NCV_REDUCE))'

# A unit that fails stops nothing, so every unit gets a figure
synth-units: syn-tools
	@failed=""; \
	for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	for unit in $(SYN_UNITS); do \
	  cat $(SYN_BUILD)/$$unit.synth.txt 2>/dev/null || echo "$$unit: no summary"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth failed:$$failed" >&2; exit 1; fi

# ----------------------------------------------------------------------------
# Hierarchical synthesis of ncv_top
# ----------------------------------------------------------------------------

# Every unit is synthesized on its own, one at a time. The top level is then
# synthesized with the units as black boxes, linked to the unit netlists and
# timed as one netlist, so the paths between units are timed in full.
synth-hier: syn-tools
	@failed=""; \
	for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory synth-hier-top || failed="$$failed ncv_top"; \
	if [ -n "$$failed" ]; then echo "synth-hier failed:$$failed" >&2; exit 1; fi

# Glue, assembly and timing from the unit netlists already in the build folder
synth-hier-top: syn-tools
	$(call ORFS,ncv_top,,$(SYN_UNITS)) clean_synth
	$(call ORFS,ncv_top,,$(SYN_UNITS)) $(SYN_WORK)/results/asap7/ncv_top_glue/base/1_2_yosys.v
	bash $(SYN_ROOT)/syn/hier_report.sh "$(SYN_UNITS)" $(SYN_ROOT) $(SYN_WORK) \
	  '$(call ORFS,ncv_top,,$(SYN_UNITS))'

# ----------------------------------------------------------------------------
# Gate-level simulation of ncv_ras
# ----------------------------------------------------------------------------

GATE_BUILD    = $(SYN_BUILD)/gate
GATE_NETLIST  = $(SYN_WORK)/results/asap7/ncv_ras/base/1_2_yosys.v
GATE_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
GATE_SEEDS   ?= 1 2 3 4
GATE_WIDTH    = $$(($$(sed -n 's/^ *[a-z]*put \[\([0-9]*\):0\] $(1);/\1/p' $(GATE_NETLIST)) + 1))

.PHONY: gate-ras

# The unit test runs on the netlist from random initial flop values, one run
# per seed, and Icarus checks that reset clears every unknown value.
gate-ras:
	@test -s $(GATE_NETLIST) || { echo "gate-ras: run make synth UNIT=ncv_ras first" >&2; exit 1; }
	@test -n "$(GATE_CELLS)" || { echo "gate-ras: no ASAP7 cell models below FLOW_HOME" >&2; exit 1; }
	mkdir -p $(GATE_BUILD)/ras
	verilator --cc --exe --build -j $(JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
	  -Wno-SPECIFYIGN --timescale 1ps/1ps --x-assign unique --x-initial unique \
	  -CFLAGS -I$(SYN_ROOT)/sw --top-module ncv_ras_tb --Mdir $(GATE_BUILD)/ras \
	  -o Vncv_ras_tb $(SYN_ROOT)/rtl/ncv_pkg.sv $(GATE_NETLIST) $(GATE_CELLS) \
	  $(SYN_ROOT)/dv/unit/ras/ncv_ras_tb.sv $(SYN_ROOT)/dv/unit/ras/ncv_ras_test.cpp \
	  > $(GATE_BUILD)/ras/build.log 2>&1 || { tail -20 $(GATE_BUILD)/ras/build.log; exit 1; }
	@for seed in $(GATE_SEEDS); do \
	  $(GATE_BUILD)/ras/Vncv_ras_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    > $(GATE_BUILD)/ras/seed_$$seed.log 2>&1; \
	  echo "gate-ras: seed $$seed $$(tail -2 $(GATE_BUILD)/ras/seed_$$seed.log | tr '\n' ' ')"; \
	  grep -qx PASS $(GATE_BUILD)/ras/seed_$$seed.log || exit 1; \
	done
	iverilog -g2005 -o $(GATE_BUILD)/ras/xinit.vvp \
	  -P ncv_ras_xinit_tb.EventW=$(call GATE_WIDTH,event_i) \
	  -P ncv_ras_xinit_tb.QuarW=$(call GATE_WIDTH,quarantined_i) \
	  -P ncv_ras_xinit_tb.WdogW=$(call GATE_WIDTH,wdog_limit_o) \
	  $(SYN_ROOT)/syn/gate/ncv_ras_xinit_tb.v $(GATE_NETLIST) $(GATE_CELLS) \
	  > $(GATE_BUILD)/ras/xinit_build.log 2>&1 || { tail -20 $(GATE_BUILD)/ras/xinit_build.log; exit 1; }
	@! grep -i "expects .* bit\|padding\|pruning" $(GATE_BUILD)/ras/xinit_build.log
	vvp -n $(GATE_BUILD)/ras/xinit.vvp | tee $(GATE_BUILD)/ras/xinit.log
	@grep -q "^PASS" $(GATE_BUILD)/ras/xinit.log

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

# `make pnr UNIT=ncv_vrf` lays out one unit, plain `make pnr` every unit in turn
PNR_LIST      = $(if $(filter command line environment,$(origin UNIT)),$(UNIT),$(PNR_UNITS))

pnr: syn-tools
	@failed=""; \
	for unit in $(PNR_LIST); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	for unit in $(PNR_LIST); do \
	  cat $(SYN_BUILD)/$$unit.pnr.txt 2>/dev/null || echo "$$unit: no summary"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed" >&2; exit 1; fi

# The check prints its figures before its verdict, so a failed check still
# leaves a summary. The verdict is read back from the log.
pnr-unit: syn-tools
	$(call ORFS,$(PNR_UNIT),$(PNR_REDUCE_$(PNR_UNIT))) clean_all
	$(call ORFS,$(PNR_UNIT),$(PNR_REDUCE_$(PNR_UNIT))) finish
	@logs=$(call SYN_LOGS,$(PNR_UNIT),$(PNR_REDUCE_$(PNR_UNIT))); \
	$(call ORFS,$(PNR_UNIT),$(PNR_REDUCE_$(PNR_UNIT))) run \
	  RUN_SCRIPT=$(SYN_ROOT)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check > /dev/null || true; \
	{ echo "$(PNR_UNIT)  (ASAP7, 2500 ps, routed$(if $(PNR_REDUCE_$(PNR_UNIT)), with $(PNR_REDUCE_$(PNR_UNIT))))"; \
	  grep -E "^(cells|nets|unrouted|drc|die|core|util|macros|WC|BC|pnr_check:) " $$logs/pnr_check.log | sed 's/^/  /'; \
	  echo "  flow $$(bash $(SYN_ROOT)/syn/flow_time.sh $$logs/[1-6]_*.log)"; \
	} | tee $(SYN_BUILD)/$(PNR_UNIT).pnr.txt; \
	grep -qx "pnr_check: PASS" $$logs/pnr_check.log

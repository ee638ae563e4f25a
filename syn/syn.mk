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
PNR_REDUCE_ncv_rob := rob_entries:16

ORFS          = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
                DESIGN_CONFIG=$(SYN_ROOT)/syn/config.mk NCV_ROOT=$(SYN_ROOT) \
                WORK_HOME=$(SYN_WORK) UNIT=$(1) NCV_REDUCE="$(2)"
FLOW_NAME     = $(1)$(if $(2),_reduced)
SYN_LOGS      = $(SYN_WORK)/logs/asap7/$(call FLOW_NAME,$(1),$(2))/base

# ----------------------------------------------------------------------------
# Synthesis and timing
# ----------------------------------------------------------------------------

.PHONY: synth synth-units pnr pnr-unit syn-tools

syn-tools:
	@test -n "$${FLOW_HOME:-}" || { echo "syn: FLOW_HOME is not set" >&2; exit 1; }
	@for tool in yosys openroad sta; do \
	  command -v $$tool > /dev/null || { echo "syn: $$tool not found" >&2; exit 1; }; \
	done

synth: syn-tools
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
	  grep -E "^(cells|nets|unrouted|drc|die|WC|BC|pnr_check:) " $$logs/pnr_check.log | sed 's/^/  /'; \
	  echo "  flow $$(bash $(SYN_ROOT)/syn/flow_time.sh $$logs/[1-6]_*.log)"; \
	} | tee $(SYN_BUILD)/$(PNR_UNIT).pnr.txt; \
	grep -qx "pnr_check: PASS" $$logs/pnr_check.log

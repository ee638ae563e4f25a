# ============================================================================
# config.mk
# OpenROAD flow settings for ncv units on ASAP7
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

# NCV_ROOT is the checkout the RTL is read from. syn.mk sets it.
NCV_ROOT     ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
UNIT         ?= ncv_top

export PLATFORM         = asap7
export DESIGN_NAME      = $(UNIT)
export DESIGN_NICKNAME  = $(UNIT)$(if $(NCV_REDUCE),_reduced)$(if $(NCV_GLUE_UNITS),_glue)

# The macro simulation models are left out. The slang front end turns every
# cell of ADDITIONAL_LIBS into a black box.
export VERILOG_FILES    = $(addprefix $(NCV_ROOT)/,$(filter %.sv %.v,$(shell cat $(NCV_ROOT)/rtl/ncv.f)))
export SDC_FILE         = $(NCV_ROOT)/syn/constraint.sdc

# ----------------------------------------------------------------------------
# Reduced configuration
# ----------------------------------------------------------------------------

# NCV_REDUCE lists configuration fields to change (rob_entries:16). The rest
# of the configuration is read from NcvCfg in the package and handed to the
# unit as its Cfg parameter.
comma        := ,
space        := $(subst x,,x x)
NCV_CFG      := $(subst $(comma),$(space),$(shell sed -n "/ncv_cfg_t NcvCfg = '{/,/};/p" \
                  $(NCV_ROOT)/rtl/ncv_pkg.sv | tr -d ' \n' | sed "s/.*='{//; s/};$$//"))
NCV_CFG_SET   = $(foreach field,$(NCV_CFG),$(or $(filter $(firstword $(subst :, ,$(field))):%,$(NCV_REDUCE)),$(field)))

ifneq ($(NCV_REDUCE),)
export VERILOG_TOP_PARAMS = Cfg '{$(subst $(space),$(comma),$(strip $(NCV_CFG_SET)))}
endif

# ----------------------------------------------------------------------------
# Glue of the hierarchical run
# ----------------------------------------------------------------------------

# NCV_GLUE_UNITS lists the units that stay black boxes, so only the top
# level's own logic is synthesized. syn.mk sets it for the hierarchical run.
ifneq ($(NCV_GLUE_UNITS),)
export NCV_GLUE_UNITS
export SYNTH_CANONICALIZE_TCL = $(NCV_ROOT)/syn/synth_glue.tcl
endif

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc $(NCV_SYNTH_ARGS)
export SYNTH_SLANG_ARGS   = $(NCV_SLANG_ARGS)

# The adder map is left empty so that ABC can restructure adders for timing
# instead of keeping the extracted full-adder cells as fixed boxes.
export ADDER_MAP_FILE     =

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------

MACROS                  = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

# The macro libraries have one corner only, so the same view is used at both
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

# ncv_vrf has 5,587 port bits, which crowd the die edge at 40 %. At 25 %
# global routing still overflowed on 195 edges next to the pins, with the
# platform holding back a quarter of every layer's tracks, so the unit holds
# back a tenth instead and gets more congestion iterations. Global routing
# then passes, but detailed routing has not finished (syn/README.rst).
ifeq ($(UNIT),ncv_vrf)
export CORE_UTILIZATION         ?= 25
export FASTROUTE_TCL             =
export ROUTING_LAYER_ADJUSTMENT ?= 0.10
export GLOBAL_ROUTE_ARGS        ?= -congestion_iterations 60 -congestion_report_iter_step 5 -verbose
endif

export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN      ?= 2
export PLACE_DENSITY    ?= 0.60

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------

export NUM_CORES        ?= 2

# =============================================================================
# config.mk : OpenROAD flow configuration on ASAP7
# =============================================================================

# PMC_UNIT picks the design: top for pmc_top (synthesis and timing), one unit
# (reg evt pwe tsn lim bud seq acc cpm drp ddt vtr ldo sbx) or one module of a
# unit (lim_pi, pwe_leak, pwe_charge) for a layout. PMC_PARAMS sets size or
# module parameters.
export PMC_UNIT           ?= top
export PMC_PARAMS         ?=
export PMC_BLOCK           = $(firstword $(subst _, ,$(PMC_UNIT)))

export PLATFORM            = asap7
export DESIGN_NAME         = pmc_$(PMC_UNIT)
export DESIGN_NICKNAME     = pmc_$(PMC_UNIT)

export PMC_ROOT           ?= $(abspath $(dir $(DESIGN_CONFIG))/..)
export PMC_LIST            = $(if $(filter top,$(PMC_UNIT)),rtl/pmc_top.f,rtl/$(PMC_BLOCK)/pmc_$(PMC_BLOCK).f)

export VERILOG_FILES       = $(shell sed -n '/^[^+#]/s|^|$(PMC_ROOT)/|p' $(PMC_ROOT)/$(PMC_LIST))
export VERILOG_INCLUDE_DIRS = $(PMC_ROOT)/rtl/common
export VERILOG_DEFINES     = -DSYNTHESIS -DPMC_ASAP7
export VERILOG_TOP_PARAMS  = $(PMC_PARAMS)
export SDC_FILE            = $(PMC_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 1
export ADDER_MAP_FILE      =

# RAM macros
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
                             $(PLATFORM_DIR)/lef/fakeram_256x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib
export GDS_ALLOW_EMPTY     = fake.*

# corners
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION   ?= 40
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY      ?= 0.55
export MACRO_PLACE_HALO    = 2 2

# timing repair: the hold repair aims 20 ps above zero so that the fast
# corner's hold slack after routing stays positive
export HOLD_SLACK_MARGIN  ?= 20
export PRE_CTS_TCL         = $(PMC_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PMC_ROOT)/syn/pnr_repair.tcl

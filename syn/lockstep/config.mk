LOCKSTEP_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR     := $(abspath $(LOCKSTEP_DIR)/../..)
SRAM_DIR      = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# DESIGN
RTL_FILES := $(addprefix $(REPO_DIR)/,$(shell grep -v '^\s*\(\#\|$$\)' $(REPO_DIR)/rtl/lockstep/uk_lockstep.f))

export PLATFORM        = ihp-sg13g2
export DESIGN_NAME     = uk_lockstep
export DESIGN_NICKNAME = uk_lockstep
export VERILOG_FILES   = $(RTL_FILES)
export VERILOG_DEFINES = -D UK_SRAM_MACRO
export SDC_FILE        = $(LOCKSTEP_DIR)/uk_lockstep.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_HIERARCHICAL = 1
export SYNTH_ARGS         = -noabc

# EPOCH BUFFER MACROS
SRAM_MACROS = RM_IHPSG13_2P_1024x32_c2_bm_bist RM_IHPSG13_2P_1024x16_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS       = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_LIBS      = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_TYP_LIBS  = $(ADDITIONAL_LIBS)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

# CORNERS
export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2

# FLOORPLAN AND PLACEMENT
# The block takes the interconnect's layout settings (syn/config.mk).
export CORE_UTILIZATION = 40
export CORE_MARGIN      = 25
export MAKE_TRACKS      = $(REPO_DIR)/syn/make_tracks.tcl
export FASTROUTE_TCL    = $(REPO_DIR)/syn/fastroute.tcl
export PLACE_DENSITY    = 0.60
export TNS_END_PERCENT  = 100

# LAYOUT
# make pnr sets LAYOUT, and OpenROAD then reads the netlist flat. The power grid adds a
# Metal5 grid over each SRAM macro to the platform grid.
LAYOUT ?=
export LAYOUT
export OPENROAD_HIERARCHICAL = $(if $(LAYOUT),0,1)
export PDN_TCL = $(REPO_DIR)/syn/pdn.tcl
# The macros' inputs get a larger hold margin of their own (syn/lockstep/macro_hold.tcl).
export PRE_GLOBAL_ROUTE_TCL = $(LOCKSTEP_DIR)/macro_hold.tcl

SYN_DIR     := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR    := $(abspath $(SYN_DIR)/..)
SRAM_DIR     = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# DESIGN
# UNIT selects the top (uk_min for the block). With STAGE, a uk_box run synthesizes the
# box with stage_i tied to that stage. BLACKBOXES lists the modules left out of a unit
# run. NETLISTS replaces synthesis by gate netlists, so that a unit can be timed with its
# black boxes filled in.
UNIT       ?= uk_min
NUM_PORTS  ?= 64
STAGE      ?=
BLACKBOXES ?=
NETLISTS   ?=
LAYOUT     ?=

RTL_FILES  := $(addprefix $(REPO_DIR)/,$(shell grep -v '^\s*\(\#\|$$\)' $(REPO_DIR)/rtl/uk_min.f))
BOX_STAGE  := $(if $(and $(STAGE),$(filter uk_box,$(UNIT))),$(STAGE))

export PLATFORM         = ihp-sg13g2
export DESIGN_NAME      = $(if $(BOX_STAGE),uk_box_fixed_stage,$(UNIT))
export DESIGN_NICKNAME  = $(UNIT)$(if $(STAGE),_stage$(STAGE))_n$(NUM_PORTS)
export VERILOG_FILES    = $(RTL_FILES) $(if $(BOX_STAGE),$(SYN_DIR)/uk_box_fixed_stage.sv)
export VERILOG_DEFINES  = -D UK_SRAM_MACRO -D UK_NUM_PORTS=$(NUM_PORTS)
export VERILOG_TOP_PARAMS = $(if $(BOX_STAGE),Stage $(BOX_STAGE))
export SDC_FILE         = $(SYN_DIR)/uk_min.sdc
export SYNTH_BLACKBOXES = $(BLACKBOXES)
export SYNTH_NETLIST_FILES = $(if $(filter block,$(HARDENED_BOX_ROLE)),,$(NETLISTS))
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/blackboxes.tcl

# SYNTHESIS
# A box stage is synthesized flat, so that the tied stage folds into the box logic.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_HIERARCHICAL = $(if $(BOX_STAGE),0,1)
export SYNTH_ARGS         = -noabc
export OPENROAD_HIERARCHICAL = $(if $(LAYOUT),0,1)

# RETRANSMISSION BUFFER MACROS
SRAM_MACROS = RM_IHPSG13_2P_64x32_c2 RM_IHPSG13_2P_64x22_c2

export ADDITIONAL_LEFS      = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS       = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_LIBS      = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_TYP_LIBS  = $(ADDITIONAL_LIBS)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

# FABRIC WITH A HARDENED BOX
# A layout run of the fabric hardens one box, with stage_i left as a live input, through
# the flow's block mechanism and places it for every box. The flow runs that box from
# block.mk, which is this file under a second name, with DESIGN_NAME set to uk_box. The
# box run adds the typical corner, because synthesis of the fabric reads the block's
# typical view. The flow hands its command line to the box run, so the box run drops
# NETLISTS and synthesizes the box from the RTL.
FABRIC_BOX := $(and $(LAYOUT),$(filter uk_fabric,$(UNIT)))
export BLOCKS = $(if $(and $(FABRIC_BOX),$(filter uk_fabric,$(DESIGN_NAME))),uk_box)
export HARDENED_BOX_ROLE = $(if $(FABRIC_BOX),$(if $(filter uk_box,$(DESIGN_NAME)),block,top))

# CORNERS
export CORNERS           = slow fast $(if $(filter block,$(HARDENED_BOX_ROLE)),typ)
export HOLD_SLACK_MARGIN = 0.2

# FLOORPLAN AND PLACEMENT
# The box block routes on two layers only (below), so it is spread out over a fixed
# square at about a quarter of its core and placed at a matching density.
BOX_BLOCK := $(filter block,$(HARDENED_BOX_ROLE))
FABRIC_TOP := $(filter top,$(HARDENED_BOX_ROLE))
export CORE_UTILIZATION = $(if $(HARDENED_BOX_ROLE),,40)
# The platform margin leaves about 1 um between the supply ring and the die edge, where
# the side pins on Metal3 touch the ring's via stacks. The margin is widened to keep
# the pins clear of them.
export CORE_MARGIN      = 25
# The routing tracks come from syn/make_tracks.tcl: every vertical layer at the site
# width, every horizontal layer at a ninth of the row height.
export MAKE_TRACKS      = $(SYN_DIR)/make_tracks.tcl
export FASTROUTE_TCL    = $(SYN_DIR)/fastroute.tcl
export PLACE_DENSITY    = $(if $(BOX_BLOCK),0.35,0.60)
export TNS_END_PERCENT  = 100

# FABRIC FLOORPLAN
# The fabric places its box blocks in one column per stage (syn/fabric_floorplan.tcl).
# The vertical channels between the columns carry the links between stages, and the
# horizontal channels and edges hold the fabric's own logic and its port buffers. The
# die follows from the box side, the channels and the number of stages and rows.
FABRIC_BOX_SIDE   := 540
export FABRIC_CHANNEL_X := 160
export FABRIC_CHANNEL_Y := 60
export FABRIC_EDGE_X    := 200
export FABRIC_EDGE_Y    := 120
export FABRIC_STAGE_M   := $(shell echo 'l($(NUM_PORTS))/l(2) + 0.5' | bc -l | cut -d. -f1)
FABRIC_ROWS   := $(shell echo '$(NUM_PORTS) / 2' | bc)
FABRIC_WIDTH  := $(shell echo '2 * $(FABRIC_EDGE_X) + ($(FABRIC_STAGE_M) + 1) * $(FABRIC_BOX_SIDE) + $(FABRIC_STAGE_M) * $(FABRIC_CHANNEL_X)' | bc)
FABRIC_HEIGHT := $(shell echo '2 * $(FABRIC_EDGE_Y) + $(FABRIC_ROWS) * $(FABRIC_BOX_SIDE) + ($(FABRIC_ROWS) - 1) * $(FABRIC_CHANNEL_Y)' | bc)

ifneq ($(BOX_BLOCK),)
BOX_CORE_END := $(shell echo '$(FABRIC_BOX_SIDE) - $(CORE_MARGIN)' | bc)
export DIE_AREA  = 0 0 $(FABRIC_BOX_SIDE) $(FABRIC_BOX_SIDE)
export CORE_AREA = $(CORE_MARGIN) $(CORE_MARGIN) $(BOX_CORE_END) $(BOX_CORE_END)
export IO_CONSTRAINTS = $(SYN_DIR)/io_sides.tcl
endif
ifneq ($(FABRIC_TOP),)
export DIE_AREA  = 0 0 $(FABRIC_WIDTH) $(FABRIC_HEIGHT)
export CORE_AREA = $(CORE_MARGIN) $(CORE_MARGIN) $(shell echo '$(FABRIC_WIDTH) - $(CORE_MARGIN)' | bc) $(shell echo '$(FABRIC_HEIGHT) - $(CORE_MARGIN)' | bc)
export IO_CONSTRAINTS = $(SYN_DIR)/io_sides.tcl
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/fabric_floorplan.tcl
export MACRO_PLACE_HALO = 20 20
endif

# BOX BLOCK ROUTING LAYERS
# The box block routes its signals on Metal2 and Metal3, so that the fabric can cross it on
# Metal4 and Metal5. Its pins stay on Metal2 and Metal3 at its edges, where the fabric
# reaches them. The abstract that the flow writes would still close Metal4 and Metal5 over
# the whole box, because the box's supply via stacks from Metal1 to TopMetal1 leave pads on
# them, so syn/box_abstract.tcl writes those two layers with their exact shapes.
ifneq ($(BOX_BLOCK),)
export MAX_ROUTING_LAYER = Metal3
endif

# LAYOUT
# make pnr sets LAYOUT and runs the whole flow. OpenROAD then reads the netlist flat,
# because its resizer and clock tree synthesis are not used on a kept hierarchy here.
# The power grid adds a Metal5 grid over each SRAM macro to the platform grid.
export LAYOUT
export PDN_TCL = $(SYN_DIR)/pdn.tcl

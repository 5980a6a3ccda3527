export NPL_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)
NPL_DESIGN ?= npl_top
NPL_NETLIST ?= $(NPL_ROOT)/build/syn/npl_top/npl_top.v
export NPL_SDC ?= $(NPL_ROOT)/syn/npl_top.sdc

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = $(NPL_DESIGN)
export DESIGN_NICKNAME = $(NPL_DESIGN)

# the synthesis netlist is laid out as it stands
export SYNTH_NETLIST_FILES = $(NPL_NETLIST)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(NPL_ROOT)/syn/layout/npl_layout.sdc

# SRAM macros, those that the netlist instantiates
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
NPL_MACROS := $(sort $(shell grep -ohE '\<RM_IHPSG13_1P_[0-9]+x[0-9]+_c[0-9]_bm_bist\>' $(NPL_NETLIST)))
export ADDITIONAL_LEFS = $(foreach m,$(NPL_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(NPL_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(NPL_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(NPL_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS = $(foreach m,$(NPL_MACROS),$(SRAM_DIR)/gds/$(m).gds)

export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100

# floorplan and placement
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 25 25
export MACRO_PLACEMENT_TCL = $(NPL_ROOT)/syn/layout/macro_place.tcl

# In the column, the acquisition unit's four SRAMs overflow global routing, and the host
# interface's 784 um SRAM takes most of the lower edge from its pins and crowds its channel.
ifneq ($(filter $(NPL_DESIGN),npl_acq npl_hif),)
export MACRO_PLACEMENT_TCL = $(NPL_ROOT)/syn/layout/macro_place_centre.tcl
endif

# a unit alone has its configuration bus on pins, which needs every track of the edge
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The host interface alone has 8,053 pins. On one layer a side they fill adjacent tracks
# over most of each edge, and the detailed router could not turn their wires at the edge.
# Two layers a side, each with a free track between pins, give every pin room for its via.
ifeq ($(NPL_DESIGN),npl_hif)
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
endif

export PDN_TCL = $(NPL_ROOT)/syn/layout/pdn.tcl
export PRE_FLOORPLAN_TCL = $(NPL_ROOT)/syn/layout/data_pins_only.tcl
export POST_FLOORPLAN_TCL = $(NPL_ROOT)/syn/layout/all_pins.tcl
export POST_FINAL_REPORT_TCL = $(NPL_ROOT)/syn/layout/corner_report.tcl

# decap cells break rule M1.b in the kit's DRC deck, so the rows are filled with fill cells alone
export USE_FILL = 1
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# schematic netlist for LVS, with the subcircuits of the cells and macros
export CDL_FILE = $(PLATFORM_DIR)/cdl/sg13g2_stdcell.cdl $(foreach m,$(NPL_MACROS),$(SRAM_DIR)/cdl/$(m).cdl)

NPL_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)
NPL_UNIT ?= sfd

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = npl_$(NPL_UNIT)
export DESIGN_NICKNAME = npl_$(NPL_UNIT)

# the netlist of synth-<unit> is laid out as it stands
export SYNTH_NETLIST_FILES = $(NPL_ROOT)/build/syn/$(NPL_UNIT)/npl_$(NPL_UNIT).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(NPL_ROOT)/syn/npl_unit.sdc

export CORNERS = slow fast
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100

# decap cells break rule M1.b in the kit's DRC deck, so the rows are filled with fill cells alone
export USE_FILL = 1
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# simulator: poppy with cocotb through its vpi

ifndef COCOTB_VPI
COCOTB_VPI := $(shell cocotb-config --lib-name-path vpi icarus)
COCOTB_PYTHON := $(shell cocotb-config --python-bin)
COCOTB_GPI_USERS := $(shell cocotb-config --libpython);$(shell cocotb-config --pygpi-entry-point)
export COCOTB_VPI COCOTB_PYTHON COCOTB_GPI_USERS
endif

SIM_THREADS ?= 1

# The run stops at the first failed assertion or $error, so that cocotb marks the test
# that was running as failed. The exit code still has to be read as well, because a
# failure after the last test only shows there.
# $(1) top module, $(2) module whose instances start from a random state, $(3) seed,
# $(4) parameter words (-GNAME=VALUE), $(5) sources and file-list words, $(6) log
sim_cocotb = PYGPI_PYTHON_BIN='$(COCOTB_PYTHON)' GPI_USERS='$(COCOTB_GPI_USERS)' \
  poppy sim $(5) --top $(1) $(4) \
  --timescale 1ns/1ps --threads $(SIM_THREADS) --stop-after-errors 1 \
  --two-state=random:$(3) --two-state-module $(2) \
  -vpi $(COCOTB_VPI) > $(6) 2>&1

# A plain run, without cocotb, for testbenches that read their stimulus from files.
# Loading the VPI library alone slows a run of the acquisition and CIR units from about
# 20,000 cycles a second to about 270. The command is handed to the test's own driver,
# which runs it in each folder that it prepares.
# $(1) top module, $(2) module whose instances start from a random state, $(3) seed,
# $(4) parameter words, $(5) sources and file-list words
sim_plain = poppy sim $(5) --top $(1) $(4) \
  --timescale 1ns/1ps --threads $(SIM_THREADS) --stop-after-errors 1 \
  --two-state=random:$(3) --two-state-module $(2)

# elaboration checks: latches, loops, undriven and multiply driven nets
# $(1) top module, $(2) sources and file-list words, $(3) log, $(4) macro models,
# which are read as trusted and not judged
elab_check = gatesyn lint --top $(1) --rules chip --no-latches \
  $(foreach f,$(4),--ours $(f)) $(2) > $(3) 2>&1

# synthesis: gatesyn at the slow corner, with the SRAM macros' libraries read last
# because the first library sets the time unit
SYN_STDCELL := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SYN_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SYN_THREADS ?= $(shell nproc)
syn_libs := $(SYN_STDCELL)/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(sort $(wildcard $(SYN_SRAM)/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib))
syn_lefs := $(SYN_STDCELL)/lef/sg13g2_tech.lef $(SYN_STDCELL)/lef/sg13g2_stdcell.lef \
  $(sort $(wildcard $(SYN_SRAM)/lef/RM_IHPSG13_1P_*_bm_bist.lef))
syn_dont_use := sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2
SYN_KEEP_REGISTERS ?= 0

# $(1) top module, $(2) sources and file-list words, $(3) SDC, $(4) output folder,
# which gets the netlist, the reports and summary.txt
synth_run = TMPDIR=/tmp gatesyn tools/synth.tcl --top $(1) --out $(4) --sdc $(3) \
  --threads $(SYN_THREADS) $(foreach f,$(syn_libs),--lib $(f)) \
  $(foreach f,$(syn_lefs),--lef $(f)) $(foreach c,$(syn_dont_use),--dont-use $(c)) \
  $(if $(filter 1,$(SYN_KEEP_REGISTERS)),--keep-registers) \
  -D NPL_SYNTH_MACROS $(2) > $(4)/synth.log 2>&1 \
  && { grep -E '\[FLOW-04[0-2]\]' $(4)/synth.log | sed 's/^Note: //' > $(4)/clock.txt; true; }

# Prints one row per output folder of $(2), named by the folder, and fails if any slack
# is negative. The slack is that of the layout estimate (wires, clock tree, repair); the
# static slack takes ideal clocks and unrepaired cells, so it is the more pessimistic.
# $(1) heading of the first column
synth_table = awk 'BEGIN { printf "%-8s %8s %10s %7s %14s %13s\n", "$(1)", "cells", \
  "registers", "macros", "slack (ns)", "static (ns)"; bad = 0 } \
  { n = split(FILENAME, part, "/"); \
    printf "%-8s %8d %10d %7d %14.3f %13.3f\n", part[n-1], $$3, $$5, $$7, $$9, $$11; \
    if ($$9 < 0) bad = 1 } END { exit bad }' $(addsuffix /summary.txt,$(2))

# layout: the stock OpenROAD flow scripts with laypnr in place of openroad
# $(1) config.mk, $(2) work folder, $(3) unit
pnr_run = $(MAKE) --no-print-directory -C $(2) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(1) NPL_UNIT=$(3) OPENROAD_EXE=$(shell command -v laypnr) \
  NUM_CORES=$(shell nproc) WORK_HOME=$(abspath $(2)) > $(2)/flow.log 2>&1

# Prints the final metrics of a layout in $(1) and fails on a negative slack at either
# corner, a router DRC violation or an antenna violation. $(2) design name
pnr_summary = $(PYTHON) -c 'import json, sys; \
  report = json.load(open("$(1)/logs/ihp-sg13g2/$(2)/base/6_report.json")); \
  route = json.load(open("$(1)/logs/ihp-sg13g2/$(2)/base/5_2_route.json")); \
  figures = [("setup slack (ns)", report["finish__timing__setup__ws"]), \
    ("hold slack (ns)", report["finish__timing__hold__ws"]), \
    ("router DRC violations", route["detailedroute__route__drc_errors"]), \
    ("antenna nets", route["detailedroute__antenna__violating__nets"]), \
    ("cells", report["finish__design__instance__count__stdcell"]), \
    ("cell area (um2)", report["finish__design__instance__area__stdcell"])]; \
  [print("%-22s %s" % item) for item in figures]; \
  sys.exit(figures[0][1] < 0 or figures[1][1] < 0 or figures[2][1] > 0 or figures[3][1] > 0)'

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
synth_run = TMPDIR=/tmp gatesyn tools/synth.tcl --top $(1) --out $(4) --sdc $(3) --stages $(4)/stages \
  --threads $(SYN_THREADS) $(foreach f,$(syn_libs),--lib $(f)) \
  $(foreach f,$(syn_lefs),--lef $(f)) $(foreach c,$(syn_dont_use),--dont-use $(c)) \
  $(if $(filter 1,$(SYN_KEEP_REGISTERS)),--keep-registers) \
  -D NPL_SYNTH_MACROS $(2) > $(4)/synth.log 2>&1 \
  && { grep -E '\[FLOW-04[0-2]\]' $(4)/synth.log | sed 's/^Note: //' > $(4)/clock.txt; true; }

# Prints one row per output folder of $(2), named by the folder, and fails if any slack
# is negative or the area is missing. The slack is that of the layout estimate (wires, clock
# tree, repair); the static slack takes ideal clocks and unrepaired cells, so it is the more
# pessimistic. The area of cells and macros comes from results.txt.
# $(1) heading of the first column
synth_table = awk 'BEGIN { printf "%-9s %8s %10s %7s %10s %11s %12s\n", "$(1)", "cells", \
  "registers", "macros", "area (mm2)", "slack (ns)", "static (ns)"; bad = 0 } \
  { n = split(FILENAME, part, "/"); results = FILENAME; sub(/summary\.txt$$/, "results.txt", results); \
    area = -1; while ((getline line < results) > 0) if (line ~ /^area /) { split(line, word, " "); area = word[2] } \
    close(results); if (area < 0) bad = 1; \
    printf "%-9s %8d %10d %7d %10.3f %11.3f %12.3f\n", part[n-1], $$3, $$5, $$7, area / 1e6, $$9, $$11; \
    if ($$9 < 0) bad = 1 } END { exit bad }' $(addsuffix /summary.txt,$(2))

# layout: the stock OpenROAD flow scripts with laypnr in place of openroad. The flow runs
# serially, because under a parallel make it asks for the SDC of a stage before the stage has
# written it ("No rule to make target ... 2_1_floorplan.sdc").
# $(1) config.mk, $(2) work folder, $(3) variables of the config (NAME=VALUE words),
# $(4) targets of the flow
PNR_THREADS ?= $(shell nproc)
pnr_run = $(MAKE) --no-print-directory -j1 -C $(2) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(1) $(3) OPENROAD_EXE=$(shell command -v laypnr) \
  NUM_CORES=$(PNR_THREADS) WORK_HOME=$(abspath $(2)) $(4) > $(2)/flow.log 2>&1

# equivalence: gatesyn writes the source as a flat reference, eqcheck proves a netlist
# against it with the stages of the synthesis run as hints
# $(1) top, $(2) sources and file-list words, $(3) reference file
eq_reference = TMPDIR=/tmp gatesyn ref --top $(1) $(foreach f,$(syn_libs),--lib $(f)) \
  --ignore-assertions --findings $(3).findings -o $(3) -D NPL_SYNTH_MACROS $(2)

# The check runs in folder $(1) on in/ref.v, in/net.v and the stages in in/stages, because
# eqcheck refuses inputs in its working folder and paths through symbolic links. Fill and
# antenna cells have no function and are left out. Reads past the end of an array give x
# in the reference (SV-276), so an x there may take any value. Only exit 0 passes.
# $(1) work folder, $(2) top, $(3) time limit in seconds
EQ_IGNORED := sg13g2_fill_1 sg13g2_fill_2 sg13g2_decap_4 sg13g2_decap_8 sg13g2_antennanp
eq_run = cd $(1) && { \
  echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(2)'"; \
  echo "verilog_design2_top: '$(2)'"; \
  echo "liberty_files: [$(subst $(space),$(comma) ,$(foreach f,$(syn_libs),'$(f)'))]"; \
  echo "mode: replace"; \
  echo "golden_x: dont_care"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk']"; \
  echo "hints: ['in/stages']"; \
  echo "ignored_cells: [$(subst $(space),$(comma) ,$(EQ_IGNORED))]"; \
  echo "threads: $(EQ_THREADS)"; \
  echo "budget_wall_s: $(3)"; \
  echo "report_json: report.json"; \
  } > job.yaml && eqcheck --config job.yaml > proof.log 2>&1
EQ_THREADS ?= 4

# gate-level runs of a netlist from unknown values, with the PDK's cell models and no
# timing checks, without cocotb
# $(1) top module, $(2) parameter words, $(3) sources, $(4) log
SIM_CELLS := $(SYN_STDCELL)/verilog/sg13g2_udp.v $(SYN_STDCELL)/verilog/sg13g2_stdcell.v
sim_gate_plain = poppy sim $(3) $(SIM_CELLS) --top $(1) $(2) -nospecify \
  --timescale 1ns/1ps --threads $(SIM_THREADS) --stop-after-errors 1 > $(4) 2>&1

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

# elaboration checks: latches, loops, undriven and multiply driven nets
# $(1) top module, $(2) sources and file-list words, $(3) log, $(4) macro models,
# which are read as trusted and not judged
elab_check = gatesyn lint --top $(1) --rules chip --no-latches \
  $(foreach f,$(4),--ours $(f)) $(2) > $(3) 2>&1

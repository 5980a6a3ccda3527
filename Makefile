ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PYTHON ?= python3

BUILDS := default small wide
BUILD ?= default

# lint and elab run on npl_top, or on one module given as UNIT=npl_<unit>
UNIT ?=
TOP := $(if $(UNIT),$(UNIT),npl_top)

TEST_ROOT := build/test
TESTS := $(sort $(patsubst dv/tests/%/test.mk,%,$(wildcard dv/tests/*/test.mk)))

include tools/flow.mk

comma := ,
empty :=
space := $(empty) $(empty)

.PHONY: all test lint elab regs clean
.DEFAULT_GOAL := all

all: lint elab test

# file lists
rtl_words := $(shell sed -E -e '/^[[:space:]]*(#|\/\/|$$)/d' rtl/npl_files.f)
rtl_files := $(filter-out -% +%,$(rtl_words))
rtl_abs := $(foreach w,$(rtl_words),$(if $(filter +incdir+%,$(w)),+incdir+$(ROOT)/$(patsubst +incdir+%,%,$(w)),$(if $(filter -% +%,$(w)),$(w),$(ROOT)/$(w))))
checker_files := $(sort $(wildcard $(ROOT)/dv/checkers/*.sv))

# NAME=VALUE pairs of a build, read from its file list
build_values = $(shell sed -n 's/^-G//p' rtl/npl_$(1).f)

# parameter names of module $(1), whose file is one of $(2)
module_file = $(firstword $(filter %/$(1).v %/$(1).sv,$(2)))
module_params = $(if $(call module_file,$(1),$(2)),$(shell sed -nE 's/^[^/]*\<parameter[[:space:]]+(integer[[:space:]]+)?([A-Za-z_][A-Za-z0-9_]*).*/\2/p' $(call module_file,$(1),$(2))))

# -G words for module $(1) from NAME=VALUE pairs $(2), those it declares among files $(3)
param_words = $(foreach p,$(2),$(if $(filter $(firstword $(subst =, ,$(p))),$(call module_params,$(1),$(3))),-G$(p)))

# design arguments of build $(1) for the top in use
design_args = $(if $(UNIT),-f rtl/npl_files.f $(call param_words,$(TOP),$(call build_values,$(1)),$(rtl_files)),-f rtl/npl_$(1).f)

# lint: verilator and slang on every build
VERILATOR_FLAGS := --lint-only -Wall --error-limit 100 lint/waivers.vlt
SLANG_FLAGS := -q -Werror --error-limit 100 -f lint/slang_waivers.f

.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p build/lint
	@echo "lint $(TOP) ($*)"
	@verilator $(VERILATOR_FLAGS) $(call design_args,$*) --top-module $(TOP) > build/lint/verilator_$*.log 2>&1 \
	  || { cat build/lint/verilator_$*.log; exit 1; }
	@slang $(SLANG_FLAGS) $(call design_args,$*) --top $(TOP) > build/lint/slang_$*.log 2>&1 \
	  || { cat build/lint/slang_$*.log; exit 1; }

# elab: synthesis front end on every build, with RAMs mapped to the PDK macros
SRAM_VERILOG := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
sram_models := $(wildcard $(SRAM_VERILOG)/RM_IHPSG13_1P_*_bm_bist.v)

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p build/elab
	@echo "elab $(TOP) ($*)"
	@$(call elab_check,$(TOP),-DNPL_SYNTH_MACROS $(call design_args,$*),build/elab/$*.log,$(sram_models)) \
	  || { cat build/elab/$*.log; exit 1; }

# test: every folder of dv/tests, each in build/test/<name>
# A folder's test.mk sets TOPLEVEL and COCOTB_TEST_MODULES, and may set SOURCES (test
# wrapper and other HDL, paths from the repository root, +define+ words kept as they
# are), BUILD (default, small or wide), PARAMS (NAME=VALUE words for the top) and DUT
# (the module whose instances start from a random state, TOPLEVEL by default).
# PYTHONPATH_EXTRA adds folders to the Python path. KIND = pytest runs the tests of
# PYTEST_PATHS with pytest instead of a simulation. KIND = plain runs the folder's DRIVER
# script, which writes the stimulus into files, runs the simulator command that it gets
# in NPL_SIM (without cocotb) in as many folders as it needs, and writes the results of
# the test PLAIN_NAME.
# The RTL of rtl/npl_files.f and every checker in dv/checkers are always compiled.
.PHONY: $(addprefix test-,$(TESTS)) $(addprefix run-,$(TESTS)) bench

test:
	@rm -f $(addsuffix /counts,$(addprefix $(TEST_ROOT)/,$(TESTS)))
	@$(MAKE) --no-print-directory -k $(addprefix run-,$(TESTS)) || true
	@$(PYTHON) scripts/cocotb_tests.py total $(addprefix $(TEST_ROOT)/,$(TESTS))

$(addprefix test-,$(TESTS)): test-%:
	@rm -f $(TEST_ROOT)/$*/counts
	@$(MAKE) --no-print-directory run-$* || true
	@$(PYTHON) scripts/cocotb_tests.py total $(TEST_ROOT)/$*

$(addprefix run-,$(TESTS)): run-%:
	@$(MAKE) --no-print-directory bench TEST=$*

ifdef TEST
TEST_SRC := dv/tests/$(TEST)
TEST_RUN := $(TEST_ROOT)/$(TEST)
KIND := cocotb
SOURCES :=
PARAMS :=
DUT :=
PYTEST_PATHS :=
PYTHONPATH_EXTRA :=
DRIVER :=
PLAIN_NAME :=
include $(TEST_SRC)/test.mk
DUT := $(or $(DUT),$(TOPLEVEL))
BUILD ?= default

source_abs := $(foreach f,$(SOURCES),$(if $(filter /% -% +%,$(f)),$(f),$(ROOT)/$(f)))
sim_files := $(rtl_abs) $(source_abs) $(checker_files)
param_names := $(foreach p,$(PARAMS),$(firstword $(subst =, ,$(p))))
test_values := $(foreach p,$(call build_values,$(BUILD)),$(if $(filter $(firstword $(subst =, ,$(p))),$(param_names)),,$(p))) $(PARAMS)
test_params := $(call param_words,$(TOPLEVEL),$(test_values),$(rtl_files) $(SOURCES))
test_env := $(foreach p,$(test_values),NPL_$(p)) NPL_BUILD=$(BUILD)
test_path := $(subst $(space),:,$(strip $(ROOT)/$(TEST_SRC) $(ROOT)/dv/tests $(ROOT)/dv/model $(addprefix $(ROOT)/,$(PYTHONPATH_EXTRA))))

bench: bench-$(KIND)

# Every cocotb test runs in a simulation of its own, from its own random start state.
bench-cocotb:
	@rm -rf $(TEST_RUN) && mkdir -p $(TEST_RUN)
	@echo "test $(TEST) ($(BUILD))"
	@grep -qsE '^[[:space:]]*module[[:space:]]+$(DUT)\>' $(sim_files) \
	  || { echo "$(TEST): module $(DUT) not found in the sources"; echo "0 1" > $(TEST_RUN)/counts; exit 1; }
	@names=$$($(PYTHON) scripts/cocotb_tests.py list $(test_path) $(subst $(comma), ,$(COCOTB_TEST_MODULES))); \
	for name in $$names; do \
	  run=$(ROOT)/$(TEST_RUN)/$$name; mkdir -p $$run; \
	  seed=$$(printf '%s' "$(TEST)/$$name" | cksum | cut -d' ' -f1); \
	  ( cd $$run && \
	    COCOTB_TEST_MODULES='$(COCOTB_TEST_MODULES)' COCOTB_TOPLEVEL=$(TOPLEVEL) \
	    COCOTB_TEST_FILTER="^$$(echo $$name | sed 's/\./\\./')\b" \
	    COCOTB_RANDOM_SEED=$$seed COCOTB_RESULTS_FILE=$$run/results.xml \
	    PYTHONPATH=$(test_path) $(test_env) \
	    $(call sim_cocotb,$(TOPLEVEL),$(DUT),$$seed,$(test_params),$(sim_files),$$run/sim.log); \
	    echo $$? > $$run/rc ); \
	done; \
	$(PYTHON) scripts/cocotb_tests.py count $(TEST_RUN) $$names

bench-plain:
	@rm -rf $(TEST_RUN) && mkdir -p $(TEST_RUN)/$(PLAIN_NAME)
	@echo "test $(TEST) ($(BUILD), plain)"
	@grep -qsE '^[[:space:]]*module[[:space:]]+$(DUT)\>' $(sim_files) \
	  || { echo "$(TEST): module $(DUT) not found in the sources"; echo "0 1" > $(TEST_RUN)/counts; exit 1; }
	@run=$(ROOT)/$(TEST_RUN)/$(PLAIN_NAME); \
	seed=$$(printf '%s' "$(TEST)/$(PLAIN_NAME)" | cksum | cut -d' ' -f1); \
	( cd $$run && PYTHONPATH=$(test_path) $(test_env) NPL_SEED=$$seed \
	  NPL_SIM="$(call sim_plain,$(TOPLEVEL),$(DUT),$$seed,$(test_params),$(sim_files))" \
	  $(PYTHON) $(ROOT)/$(TEST_SRC)/$(DRIVER) > $$run/sim.log 2>&1; echo $$? > $$run/rc ); \
	$(PYTHON) scripts/cocotb_tests.py count $(TEST_RUN) $(PLAIN_NAME)

bench-pytest:
	@rm -rf $(TEST_RUN) && mkdir -p $(TEST_RUN)/pytest
	@echo "test $(TEST) (pytest)"
	@PYTHONPATH=$(test_path) $(PYTHON) -m pytest -q -p no:cacheprovider \
	  --junitxml=$(TEST_RUN)/pytest/results.xml $(PYTEST_PATHS) > $(TEST_RUN)/pytest/sim.log 2>&1; \
	echo $$? > $(TEST_RUN)/pytest/rc; \
	$(PYTHON) scripts/cocotb_tests.py count $(TEST_RUN) pytest
endif

# synth: the default build at the slow corner, whole or unit by unit, into build/syn
SYN_ROOT := build/syn
UNITS := fe trk acq cir sfd fp sts pay tx rrc key hif

.PHONY: synth synth-units $(addprefix synth-,$(UNITS))

synth:
	@rm -rf $(SYN_ROOT)/npl_top && mkdir -p $(SYN_ROOT)/npl_top
	@echo "synth npl_top (default)"
	@$(call synth_run,npl_top,-f rtl/npl_default.f,syn/npl_top.sdc,$(SYN_ROOT)/npl_top) \
	  || { tail -n 40 $(SYN_ROOT)/npl_top/synth.log; exit 1; }
	@cat $(SYN_ROOT)/npl_top/clock.txt
	@$(call synth_table,top,$(SYN_ROOT)/npl_top)

synth-units: $(addprefix synth-,$(UNITS))
	@$(call synth_table,unit,$(addprefix $(SYN_ROOT)/,$(UNITS)))

$(addprefix synth-,$(UNITS)): synth-%:
	@rm -rf $(SYN_ROOT)/$* && mkdir -p $(SYN_ROOT)/$*
	@echo "synth npl_$* (default)"
	@$(call synth_run,npl_$*,-f rtl/npl_files.f $(call param_words,npl_$*,$(call build_values,default),$(rtl_files)),syn/npl_unit.sdc,$(SYN_ROOT)/$*) \
	  || { tail -n 40 $(SYN_ROOT)/$*/synth.log; exit 1; }

# pnr: layout of one unit from its synth-<unit> netlist, outside CI
PNR_UNIT ?= sfd
PNR_ROOT := $(SYN_ROOT)/pnr

.PHONY: pnr

pnr: synth-$(PNR_UNIT)
	@rm -rf $(PNR_ROOT)/$(PNR_UNIT) && mkdir -p $(PNR_ROOT)/$(PNR_UNIT)
	@echo "pnr npl_$(PNR_UNIT)"
	@$(call pnr_run,$(ROOT)/syn/layout/config.mk,$(PNR_ROOT)/$(PNR_UNIT),$(PNR_UNIT)) \
	  || { tail -n 40 $(PNR_ROOT)/$(PNR_UNIT)/flow.log; exit 1; }
	@$(call pnr_summary,$(PNR_ROOT)/$(PNR_UNIT),npl_$(PNR_UNIT))

# acquisition target at its full count, outside the suite
.PHONY: acq-target
acq-target:
	@NPL_ACQ_TARGET_FULL=1 $(MAKE) --no-print-directory test-acq_target

# clock-offset target at its full count, outside the suite
.PHONY: ppm-target
ppm-target:
	@NPL_PPM_TARGET_FULL=1 $(MAKE) --no-print-directory test-ppm_target

# mutants: every row of dv/mutants/mutants.tsv in a copy of its own under build/mutants
.PHONY: mutants
mutants:
	@$(PYTHON) scripts/mutants.py run -j $(shell nproc)

# register header
regs:
	$(PYTHON) scripts/gen_regs_h.py rtl/include sw/npl_regs.h

clean:
	rm -rf build

# ranging scenarios over many blocks, outside the suite
.PHONY: ranging-long
ranging-long:
	@NPL_RANGING_LONG=1 $(MAKE) --no-print-directory test-top_ranging

# formal: bounded proofs of the round controller with the result FIFO at two sessions
.PHONY: formal
formal:
	@rm -rf build/formal && mkdir -p build/formal
	@echo "formal npl_rrc (SESSIONS 2)"
	@cp formal/npl_rrc.sby build/formal/
	@cd build/formal && TMPDIR=/tmp sby -f npl_rrc.sby prove > npl_rrc.log 2>&1 \
	  || { tail -n 20 npl_rrc.log; exit 1; }
	@grep -E 'summary|DONE' build/formal/npl_rrc.log

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PYTHON ?= python3

BUILDS := default small wide
BUILD ?= default

# lint and elab run on npl_top, or on one module given as UNIT=npl_<unit>
UNIT ?=
TOP := $(if $(UNIT),$(UNIT),npl_top)

TEST_ROOT := build/test
TESTS := $(sort $(patsubst dv/tests/%/test.mk,%,$(wildcard dv/tests/*/test.mk)))

# the same testbenches on Verilator, which counts line and branch coverage
VTEST_ROOT := build/vtest
VBUILD_ROOT := build/vbuild
PYTEST_TESTS := $(sort $(patsubst dv/tests/%/test.mk,%,$(shell grep -lE '^[[:space:]]*KIND[[:space:]]*=[[:space:]]*pytest' dv/tests/*/test.mk)))
VTESTS := $(filter-out $(PYTEST_TESTS),$(TESTS))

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

# lint: verilator and slang on every build, the checkers bound in on a second pass of each
VERILATOR_FLAGS := --lint-only -Wall --error-limit 100 lint/waivers.vlt
SLANG_FLAGS := -q -Werror --error-limit 100 -f lint/slang_waivers.f

.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p build/lint
	@echo "lint $(TOP) ($*)"
	@verilator $(VERILATOR_FLAGS) $(call design_args,$*) --top-module $(TOP) > build/lint/verilator_$*.log 2>&1 \
	  || { cat build/lint/verilator_$*.log; exit 1; }
	@verilator $(VERILATOR_FLAGS) lint/checker_waivers.vlt $(call design_args,$*) $(checker_files) \
	  --top-module $(TOP) > build/lint/checkers_$*.log 2>&1 || { cat build/lint/checkers_$*.log; exit 1; }
	@slang $(SLANG_FLAGS) $(call design_args,$*) $(checker_files) --top $(TOP) > build/lint/slang_$*.log 2>&1 \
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
.PHONY: $(addprefix test-,$(TESTS)) $(addprefix run-,$(TESTS)) $(addprefix plan-,$(TESTS)) bench
.PHONY: $(addprefix vplan-,$(VTESTS)) test-full
.PHONY: test-verilator coverage $(addprefix vtest-,$(VTESTS)) $(addprefix vrun-,$(VTESTS))
.PHONY: $(addprefix vbuild-,$(VTESTS))

# The suite is planned first, so that every test of every folder is one job of a single
# make, and the jobs start longest first by the times in TEST_TIMES. A job missing from
# the table starts before all others. The folders of FAST_VL_TESTS, the long top-level
# scenarios, run on Verilator, which runs them faster, into build/vtest; their models are
# built before the jobs start. make test-full runs them on the simulator as well.
TEST_TIMES := dv/tests/test_times.txt
FAST_VL_TESTS ?= top_ranging top_review top
SIM_TESTS := $(filter-out $(FAST_VL_TESTS),$(TESTS))
test_runs := $(addprefix $(TEST_ROOT)/,$(SIM_TESTS)) $(addprefix $(VTEST_ROOT)/,$(FAST_VL_TESTS))

test:
	@rm -f $(addsuffix /counts,$(test_runs))
	@$(MAKE) --no-print-directory -k $(addprefix plan-,$(SIM_TESTS)) $(addprefix vplan-,$(FAST_VL_TESTS)) || true
	@builds=$$(for name in $(FAST_VL_TESTS); do \
	    echo "$$($(MAKE) -s --no-print-directory TEST=$$name ON_VERILATOR=1 vl-key) $$name"; \
	  done | sort -u -k1,1 | awk '{ print "vbuild-" $$2 }'); \
	[ -z "$$builds" ] || $(MAKE) --no-print-directory -k $$builds || true
	@jobs=$$($(PYTHON) scripts/cocotb_tests.py order $(TEST_TIMES) $(test_runs)); \
	[ -z "$$jobs" ] || $(MAKE) --no-print-directory -k $$jobs || true
	@for run in $(test_runs); do \
	  simulator=$$(case $$run in $(VTEST_ROOT)/*) echo verilator;; esac); \
	  if [ -f $$run/names ] && [ ! -f $$run/counts ]; then \
	    NPL_SIMULATOR=$$simulator $(PYTHON) scripts/cocotb_tests.py count $$run $$(cat $$run/names); \
	  fi; \
	done
	@$(PYTHON) scripts/cocotb_tests.py total $(test_runs)

$(addprefix plan-,$(TESTS)): plan-%:
	@$(MAKE) --no-print-directory bench-plan TEST=$*

$(addprefix vplan-,$(VTESTS)): vplan-%:
	@$(MAKE) --no-print-directory bench-plan TEST=$* ON_VERILATOR=1

# job.<folder> runs a whole folder, job.<folder>.<module>.<test> one cocotb test, and
# vjob the same on Verilator
job.%:
	@$(MAKE) --no-print-directory TEST=$(firstword $(subst ., ,$*)) \
	  $(if $(findstring .,$*),one.$(patsubst $(firstword $(subst ., ,$*)).%,%,$*),bench)

vjob.%:
	@$(MAKE) --no-print-directory TEST=$(firstword $(subst ., ,$*)) ON_VERILATOR=1 \
	  $(if $(findstring .,$*),one.$(patsubst $(firstword $(subst ., ,$*)).%,%,$*),bench)

# slowest runs of the last make test, and the times that order the next one
.PHONY: test-times test-times-save
test-times:
	@$(PYTHON) scripts/cocotb_tests.py times $(addprefix $(TEST_ROOT)/,$(TESTS))

test-times-save:
	@$(PYTHON) scripts/cocotb_tests.py save $(TEST_TIMES) $(addprefix $(TEST_ROOT)/,$(TESTS))

$(addprefix test-,$(TESTS)): test-%:
	@rm -f $(TEST_ROOT)/$*/counts
	@$(MAKE) --no-print-directory run-$* || true
	@$(PYTHON) scripts/cocotb_tests.py total $(TEST_ROOT)/$*

$(addprefix run-,$(TESTS)): run-%:
	@$(MAKE) --no-print-directory bench TEST=$*

# Verilator: one build per top, parameter set and source list, shared by the folders
# that agree on them, and one run of it per cocotb test
# Every model is built first, one folder for each build key, so that no job slot waits
# on the lock of a build that another folder is compiling.
test-verilator:
	@rm -f $(addsuffix /counts,$(addprefix $(VTEST_ROOT)/,$(VTESTS)))
	@builds=$$(for name in $(VTESTS); do \
	    echo "$$($(MAKE) -s --no-print-directory TEST=$$name ON_VERILATOR=1 vl-key) $$name"; \
	  done | sort -u -k1,1 | awk '{ print "vbuild-" $$2 }'); \
	$(MAKE) --no-print-directory -k $$builds || true
	@$(MAKE) --no-print-directory -k $(addprefix vrun-,$(VTESTS)) || true
	@$(PYTHON) scripts/cocotb_tests.py total $(addprefix $(VTEST_ROOT)/,$(VTESTS))

$(addprefix vtest-,$(VTESTS)): vtest-%:
	@rm -f $(VTEST_ROOT)/$*/counts
	@$(MAKE) --no-print-directory vrun-$* || true
	@$(PYTHON) scripts/cocotb_tests.py total $(VTEST_ROOT)/$*

$(addprefix vbuild-,$(VTESTS)): vbuild-%:
	@$(MAKE) --no-print-directory TEST=$* ON_VERILATOR=1 vl-build-shared

$(addprefix vrun-,$(VTESTS)): vrun-%:
	@$(MAKE) --no-print-directory bench TEST=$* ON_VERILATOR=1

# coverage: line and branch coverage of the RTL per unit and the cover points of the
# checkers, from the Verilator runs of make test (FAST_VL_TESTS) and of COVERAGE_TESTS,
# which runs here. Without the runs of make test it runs those folders as well.
COVERAGE_TESTS ?= fe trk acq cir sfd fp sts pay tx rrc rrc_tof rrc_pick rrc_aes key hif div ram_sp \
  ram_sp_tiles viterbi
coverage_runs := $(addprefix $(VTEST_ROOT)/,$(COVERAGE_TESTS) $(FAST_VL_TESTS))

coverage:
	@missing=$$(for name in $(FAST_VL_TESTS); do [ -f $(VTEST_ROOT)/$$name/counts ] || printf '%s ' $$name; done); \
	$(MAKE) --no-print-directory test-verilator VTESTS="$(COVERAGE_TESTS) $$missing" || true
	@$(PYTHON) scripts/coverage_report.py --out build/coverage --min 90 --bins $(coverage_runs)

# every test at its full count, outside CI, for a release: the suite on the simulator alone,
# the folders of FAST_VL_TESTS on Verilator, the long ranging scenarios on both, and the
# full-count targets that split or change their runs
FULL_ROOT := build/full
full_env := NPL_FP_TARGET_FULL=1 NPL_ACQ_TARGET_FULL=1 NPL_ACQ_TARGET_SEEDS=1 NPL_ACQ_BOUND_FULL=1 \
  NPL_FP_BOUND_FULL=1 NPL_RXFRONT_FULL=1 NPL_RXCLEAN_FULL=1 NPL_TOP_MPATH_FULL=1 NPL_TRIM_ROUNDS=10 NPL_TRIM_OFFSET_PPM=6 NPL_DATA_FER_FRAMES=20 NPL_DATA_FER_SNR=-10,-4,2
full_steps := \
  "$(full_env) $(MAKE) test FAST_VL_TESTS= TEST_ROOT=$(FULL_ROOT)/sim" \
  "$(MAKE) test-verilator VTESTS='$(FAST_VL_TESTS)' VTEST_ROOT=$(FULL_ROOT)/vl" \
  "NPL_RANGING_LONG=1 $(MAKE) test-top_ranging TEST_ROOT=$(FULL_ROOT)/long_sim" \
  "NPL_RANGING_LONG=1 $(MAKE) vtest-top_ranging VTEST_ROOT=$(FULL_ROOT)/long_vl" \
  "$(MAKE) ppm-target PPM_ROOT=$(FULL_ROOT)/ppm_target" \
  "$(MAKE) acq-target-k31 TEST_ROOT=$(FULL_ROOT)/acq_k31" \
  "$(MAKE) sts-attacks TEST_ROOT=$(FULL_ROOT)/sts_attacks"

test-full:
	@status=0; for step in $(full_steps); do \
	  echo "== $$step"; sh -c "$$step" || { echo "failed: $$step"; status=1; }; \
	done; exit $$status

ifdef TEST
TEST_SRC := dv/tests/$(TEST)
TEST_RUN := $(if $(ON_VERILATOR),$(VTEST_ROOT),$(TEST_ROOT))/$(TEST)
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

bench: bench-$(KIND)$(if $(ON_VERILATOR),-verilator)

# A cocotb folder is planned as one job a test and counted after the last one, any other
# folder as one job.
job_prefix := $(if $(ON_VERILATOR),vjob,job)
.PHONY: bench-plan
bench-plan:
	@rm -rf $(TEST_RUN) && mkdir -p $(TEST_RUN)
	@if [ "$(KIND)" != cocotb ]; then \
	  echo "$(job_prefix).$(TEST) $(TEST)/$(or $(PLAIN_NAME),pytest)" > $(TEST_RUN)/jobs; \
	elif ! grep -qsE '^[[:space:]]*module[[:space:]]+$(DUT)\>' $(sim_files); then \
	  echo "$(TEST): module $(DUT) not found in the sources"; echo "0 1" > $(TEST_RUN)/counts; \
	else \
	  echo "test $(TEST) ($(BUILD))"; \
	  names=$$($(cocotb_names)) || exit 1; \
	  echo $$names > $(TEST_RUN)/names; \
	  for name in $$names; do echo "$(job_prefix).$(TEST).$$name $(TEST)/$$name"; done > $(TEST_RUN)/jobs; \
	fi

# Every cocotb test runs in a simulation of its own, from its own random start state,
# as a job of its own.
cocotb_names = $(PYTHON) scripts/cocotb_tests.py list $(test_path) $(subst $(comma), ,$(COCOTB_TEST_MODULES))
cocotb_env = COCOTB_TEST_MODULES='$(COCOTB_TEST_MODULES)' COCOTB_TOPLEVEL=$(TOPLEVEL) \
  COCOTB_TEST_FILTER="^$$(echo $* | sed 's/\./\\./')\b" \
  COCOTB_RANDOM_SEED=$$seed COCOTB_RESULTS_FILE=$$run/results.xml \
  PYTHONPATH=$(test_path) $(test_env)

bench-cocotb:
	@rm -rf $(TEST_RUN) && mkdir -p $(TEST_RUN)
	@echo "test $(TEST) ($(BUILD))"
	@grep -qsE '^[[:space:]]*module[[:space:]]+$(DUT)\>' $(sim_files) \
	  || { echo "$(TEST): module $(DUT) not found in the sources"; echo "0 1" > $(TEST_RUN)/counts; exit 1; }
	@names=$$($(cocotb_names)); \
	$(MAKE) --no-print-directory -k TEST=$(TEST) \
	  $$(for name in $$names; do printf 'one.%s ' $$name; done); \
	$(PYTHON) scripts/cocotb_tests.py count $(TEST_RUN) $$names

# each run keeps its start and end time
ifndef ON_VERILATOR
one.%:
	@run=$(ROOT)/$(TEST_RUN)/$*; mkdir -p $$run; \
	seed=$$(printf '%s' "$(TEST)/$*" | cksum | cut -d' ' -f1); \
	( start=$$(date +%s.%N); cd $$run && $(cocotb_env) \
	  $(call sim_cocotb,$(TOPLEVEL),$(DUT),$$seed,$(test_params),$(sim_files),$$run/sim.log); \
	  echo $$? > $$run/rc; echo "$$start $$(date +%s.%N)" > $$run/wall; times > $$run/cpu )
endif

bench-plain:
	@rm -rf $(TEST_RUN) && mkdir -p $(TEST_RUN)/$(PLAIN_NAME)
	@echo "test $(TEST) ($(BUILD), plain)"
	@grep -qsE '^[[:space:]]*module[[:space:]]+$(DUT)\>' $(sim_files) \
	  || { echo "$(TEST): module $(DUT) not found in the sources"; echo "0 1" > $(TEST_RUN)/counts; exit 1; }
	@run=$(ROOT)/$(TEST_RUN)/$(PLAIN_NAME); \
	seed=$$(printf '%s' "$(TEST)/$(PLAIN_NAME)" | cksum | cut -d' ' -f1); \
	( start=$$(date +%s.%N); cd $$run && PYTHONPATH=$(test_path) $(test_env) NPL_SEED=$$seed \
	  NPL_SIM="$(call sim_plain,$(TOPLEVEL),$(DUT),$$seed,$(test_params),$(sim_files))" \
	  $(PYTHON) $(ROOT)/$(TEST_SRC)/$(DRIVER) > $$run/sim.log 2>&1; echo $$? > $$run/rc; \
	  echo "$$start $$(date +%s.%N)" > $$run/wall; times > $$run/cpu ); \
	$(PYTHON) scripts/cocotb_tests.py count $(TEST_RUN) $(PLAIN_NAME)

ifdef ON_VERILATOR
# Verilator builds: every assertion on, coverage of lines and branches (and of the
# covergroups where npl_top and its checker are built), and a random start state set by
# the seed of each run. The top's inputs are cleared at time 0, as
# the simulator starts them, because a testbench may start its clock before it drives
# the reset.
# Initial values count as edges, as on the simulator. Without that a reset that is low
# from time 0 never triggers the reset synchronizer, whose random output then releases
# the checkers until the first clock edge.
vl_kind := $(if $(filter plain,$(KIND)),plain,cocotb)

# The generated code is split into functions of at most 3,000 statements and compiled
# at -O1. The unrolled taps of the matched filter make single functions of several
# megabytes, which took over 200 s a file at the default -Os against 19 s at -O1.
VL_OPT ?= -O1
vl_flags := --timing --assert --coverage-line --output-split-cfuncs 3000 \
  --x-assign unique --x-initial unique --x-initial-edge -Wno-fatal -Wno-lint -Wno-style \
  --timescale 1ns/1ps --prefix Vtop -o Vtop
ifeq ($(DUT),npl_top)
vl_flags += --coverage-user
endif

# Modules whose nets stay private. No test reads inside the lanes of the matched filter,
# and its 1,024 public tap copies would keep Verilator from folding them.
VL_PRIVATE := npl_acq_mf_lane

# the key names the build folder, so a change of sources list, parameters or options
# gives a new build and an edit elsewhere in the Makefile none
vl_key := $(TOPLEVEL)-$(vl_kind)-$(shell printf '%s' '$(BUILD) $(test_params) $(SOURCES) $(vl_flags) $(VL_OPT) $(VL_PRIVATE)' | cksum | cut -d' ' -f1)
vl_dir := $(ROOT)/$(VBUILD_ROOT)/$(vl_key)
vl_inputs := $(filter-out -% +%,$(sim_files)) $(wildcard $(ROOT)/rtl/include/*.vh) \
  $(ROOT)/scripts/vl_zero_inputs.py $(ROOT)/scripts/vl_config.py $(ROOT)/scripts/coverage_exclusions.txt
vl_cocotb_lib := $(shell cocotb-config --lib-dir)
vl_common := --top-module $(TOPLEVEL) $(vl_flags) $(vl_dir)/npl_vl.vlt $(test_params) $(sim_files) \
  $(vl_dir)/npl_vl_zero_inputs.sv
vl_cocotb := -cc --exe --vpi \
  -LDFLAGS "-Wl,-rpath,$(vl_cocotb_lib) -L$(vl_cocotb_lib) -lcocotbvpi_verilator" \
  $(vl_common) $(shell cocotb-config --share)/lib/verilator/verilator.cpp
vl_plain := --main --exe $(vl_common)
vl_run = +verilator+rand+reset+2 +verilator+seed+$$(( $(1) % 2147483647 + 1 ))

.PHONY: vl-build vl-build-shared vl-key
vl-build: $(vl_dir)/Vtop

vl-key:
	@echo $(vl_key)

$(vl_dir)/Vtop: $(vl_inputs)
	@rm -rf $(vl_dir) && mkdir -p $(vl_dir)
	@echo "verilate $(TOPLEVEL) ($(BUILD), $(vl_kind)) into $(VBUILD_ROOT)/$(vl_key)"
	@$(PYTHON) scripts/vl_zero_inputs.py $(TOPLEVEL) $(vl_dir)/npl_vl_zero_inputs.sv $(filter-out -% +%,$(sim_files))
	@$(PYTHON) scripts/vl_config.py $(vl_dir)/npl_vl.vlt \
	  $(if $(filter cocotb,$(vl_kind)),--public-except $(subst $(space),$(comma),$(VL_PRIVATE))) \
	  $(filter-out -% +%,$(sim_files))
	@verilator -Mdir $(vl_dir) $(vl_$(vl_kind)) > $(vl_dir)/verilate.log 2>&1 \
	  && $(MAKE) -s -C $(vl_dir) -f Vtop.mk OPT_FAST=$(VL_OPT) > $(vl_dir)/compile.log 2>&1 \
	  || { tail -n 30 $(vl_dir)/verilate.log $(vl_dir)/compile.log; rm -f $@; exit 1; }

# folders that share a build wait for each other here
vl_build = mkdir -p $(ROOT)/$(VBUILD_ROOT) && flock $(vl_dir).lock \
  $(MAKE) --no-print-directory TEST=$(TEST) ON_VERILATOR=1 vl-build

vl-build-shared:
	@$(vl_build)

bench-cocotb-verilator:
	@rm -rf $(TEST_RUN) && mkdir -p $(TEST_RUN)
	@echo "test $(TEST) ($(BUILD), verilator)"
	@grep -qsE '^[[:space:]]*module[[:space:]]+$(DUT)\>' $(sim_files) \
	  || { echo "$(TEST): module $(DUT) not found in the sources"; echo "0 1" > $(TEST_RUN)/counts; exit 1; }
	@$(vl_build) || { echo "$(TEST): Verilator build failed"; echo "0 1" > $(TEST_RUN)/counts; exit 1; }
	@names=$$($(cocotb_names)); \
	$(MAKE) --no-print-directory -k TEST=$(TEST) ON_VERILATOR=1 \
	  $$(for name in $$names; do printf 'one.%s ' $$name; done); \
	NPL_SIMULATOR=verilator $(PYTHON) scripts/cocotb_tests.py count $(TEST_RUN) $$names

one.%:
	@run=$(ROOT)/$(TEST_RUN)/$*; mkdir -p $$run; \
	seed=$$(printf '%s' "$(TEST)/$*" | cksum | cut -d' ' -f1); \
	( start=$$(date +%s.%N); cd $$run && $(cocotb_env) \
	  PYGPI_PYTHON_BIN='$(COCOTB_PYTHON)' GPI_USERS='$(COCOTB_GPI_USERS)' \
	  $(vl_dir)/Vtop $(call vl_run,$$seed) > $$run/sim.log 2>&1; \
	  echo $$? > $$run/rc; echo "$$start $$(date +%s.%N)" > $$run/wall; times > $$run/cpu )

bench-plain-verilator:
	@rm -rf $(TEST_RUN) && mkdir -p $(TEST_RUN)/$(PLAIN_NAME)
	@echo "test $(TEST) ($(BUILD), plain, verilator)"
	@grep -qsE '^[[:space:]]*module[[:space:]]+$(DUT)\>' $(sim_files) \
	  || { echo "$(TEST): module $(DUT) not found in the sources"; echo "0 1" > $(TEST_RUN)/counts; exit 1; }
	@$(vl_build) || { echo "$(TEST): Verilator build failed"; echo "0 1" > $(TEST_RUN)/counts; exit 1; }
	@run=$(ROOT)/$(TEST_RUN)/$(PLAIN_NAME); \
	seed=$$(printf '%s' "$(TEST)/$(PLAIN_NAME)" | cksum | cut -d' ' -f1); \
	( start=$$(date +%s.%N); cd $$run && PYTHONPATH=$(test_path) $(test_env) NPL_SEED=$$seed \
	  NPL_SIM="$(vl_dir)/Vtop $(call vl_run,$$seed)" \
	  $(PYTHON) $(ROOT)/$(TEST_SRC)/$(DRIVER) > $$run/sim.log 2>&1; echo $$? > $$run/rc; \
	  echo "$$start $$(date +%s.%N)" > $$run/wall; times > $$run/cpu ); \
	NPL_SIMULATOR=verilator $(PYTHON) scripts/cocotb_tests.py count $(TEST_RUN) $(PLAIN_NAME)
endif

bench-pytest:
	@rm -rf $(TEST_RUN) && mkdir -p $(TEST_RUN)/pytest
	@echo "test $(TEST) (pytest)"
	@( start=$$(date +%s.%N); PYTHONPATH=$(test_path) $(PYTHON) -m pytest -q -p no:cacheprovider \
	  --junitxml=$(TEST_RUN)/pytest/results.xml $(PYTEST_PATHS) > $(TEST_RUN)/pytest/sim.log 2>&1; \
	  echo $$? > $(TEST_RUN)/pytest/rc; echo "$$start $$(date +%s.%N)" > $(TEST_RUN)/pytest/wall; \
	  times > $(TEST_RUN)/pytest/cpu ); \
	$(PYTHON) scripts/cocotb_tests.py count $(TEST_RUN) pytest
endif

# synth: the default build at the slow corner, whole or unit by unit, into build/syn
SYN_ROOT := build/syn
UNITS := fe trk acq cir sfd fp sts pay tx rrc key hif \
  rrc_seq rrc_sched rrc_pick rrc_xchg rrc_tof rrc_aes

.PHONY: synth synth-units $(addprefix synth-,$(UNITS))

# the top of another build (BUILD=small or wide) goes to build/syn/npl_top_<build>
syn_top := $(SYN_ROOT)/npl_top$(if $(filter-out default,$(BUILD)),_$(BUILD))

synth:
	@rm -rf $(syn_top) && mkdir -p $(syn_top)
	@echo "synth npl_top ($(BUILD))"
	@$(call synth_run,npl_top,-f rtl/npl_$(BUILD).f,syn/npl_top.sdc,$(syn_top)) \
	  || { tail -n 40 $(syn_top)/synth.log; exit 1; }
	@cat $(syn_top)/clock.txt
	@$(PYTHON) syn/unit_table.py $(syn_top)/npl_top.v
	@$(call synth_table,top,$(syn_top))

synth-units: $(addprefix synth-,$(UNITS))
	@$(call synth_table,unit,$(addprefix $(SYN_ROOT)/,$(UNITS)))

# a unit at another build's parameters (BUILD=small or wide) goes to build/syn/<unit>_<build>
syn_unit = $(SYN_ROOT)/$(1)$(if $(filter-out default,$(BUILD)),_$(BUILD))

# The units of SYN_KEEP_UNITS keep every register that is read, also one that is constant,
# equal to another or its complement from reset on. Synthesis otherwise drops or joins such
# registers, and the equivalence checker then finds no partner for them in the source.
SYN_KEEP_UNITS ?= fe trk cir
$(addprefix synth-,$(SYN_KEEP_UNITS)): SYN_KEEP_REGISTERS = 1

$(addprefix synth-,$(UNITS)): synth-%:
	@rm -rf $(call syn_unit,$*) && mkdir -p $(call syn_unit,$*)
	@echo "synth npl_$* ($(BUILD)$(if $(filter 1,$(SYN_KEEP_REGISTERS)),$(comma) every register kept))"
	@$(call synth_run,npl_$*,-f rtl/npl_files.f $(call param_words,npl_$*,$(call build_values,$(BUILD)),$(rtl_files)),syn/npl_unit.sdc,$(call syn_unit,$*)) \
	  || { tail -n 40 $(call syn_unit,$*)/synth.log; exit 1; }

# area of the first-path unit by submodule: each synthesized alone at its default parameters
# (a submodule's count includes the modules it instantiates)
FP_PARTS := npl_fp_joint npl_fp_norm npl_fp_interp npl_fp_energy npl_fp_pulse npl_div
.PHONY: synth-fp-parts $(addprefix synth-part-,$(FP_PARTS))
synth-fp-parts: $(addprefix synth-part-,$(FP_PARTS))
	@$(call synth_table,module,$(addprefix $(SYN_ROOT)/fp_parts/,$(FP_PARTS)))

$(addprefix synth-part-,$(FP_PARTS)): synth-part-%:
	@rm -rf $(SYN_ROOT)/fp_parts/$* && mkdir -p $(SYN_ROOT)/fp_parts/$*
	@echo "synth $*"
	@$(call synth_run,$*,-f rtl/npl_files.f,syn/npl_unit.sdc,$(SYN_ROOT)/fp_parts/$*) \
	  || { tail -n 40 $(SYN_ROOT)/fp_parts/$*/synth.log; exit 1; }

# layout: the top, or one unit alone with LAYOUT_UNIT=<unit>, from its synthesis netlist
# to GDS, then the PDK's DRC and LVS on the GDS and the table of results, outside CI
LAYOUT_UNIT ?=
LAYOUT_ROOT := build/layout
DRC_THREADS ?= 4
layout_name := npl_$(or $(LAYOUT_UNIT),top)
layout_syn := $(SYN_ROOT)/$(or $(LAYOUT_UNIT),npl_top)
layout_dir := $(LAYOUT_ROOT)/$(layout_name)
layout_results := $(ROOT)/$(layout_dir)/results/ihp-sg13g2/$(layout_name)/base
layout_vars := NPL_DESIGN=$(layout_name) NPL_NETLIST=$(ROOT)/$(layout_syn)/$(layout_name).v \
  NPL_SDC=$(ROOT)/syn/$(if $(LAYOUT_UNIT),npl_unit,npl_top).sdc
KIT_TECH := $(PDK_ROOT)/ihp-sg13g2/libs.tech/klayout/tech
layout_macros = $(sort $(shell grep -ohE '\<RM_IHPSG13_1P_[0-9]+x[0-9]+_c[0-9]_bm_bist\>' $(layout_results)/6_final.v))
layout_cdl = $(SYN_STDCELL)/cdl/sg13g2_stdcell.cdl $(foreach m,$(layout_macros),$(SYN_SRAM)/cdl/$(m).cdl)

.PHONY: layout layout-flow layout-drc layout-lvs layout-report

layout:
	@$(MAKE) --no-print-directory layout-flow
	@$(MAKE) --no-print-directory layout-drc
	@$(MAKE) --no-print-directory layout-lvs
	@$(MAKE) --no-print-directory layout-report

$(SYN_ROOT)/npl_top/npl_top.v:
	@$(MAKE) --no-print-directory synth

$(SYN_ROOT)/%.v:
	@$(MAKE) --no-print-directory synth-$(firstword $(subst /, ,$*))

layout-flow: | $(layout_syn)/$(layout_name).v
	@rm -rf $(layout_dir) && mkdir -p $(layout_dir)
	@echo "layout $(layout_name)"
	@$(call pnr_run,$(ROOT)/syn/layout/config.mk,$(layout_dir),$(layout_vars),all $(layout_results)/6_final.cdl) \
	  || { tail -n 40 $(layout_dir)/flow.log; exit 1; }

# The PDK's deck runs on the GDS as the flow merged it. Decap cells are kept out of the
# rows by FILL_CELLS, and a violation does not stop the target, which the table judges.
layout-drc:
	@rm -rf $(layout_dir)/drc && mkdir -p $(layout_dir)/drc
	@echo "drc $(layout_name)"
	@$(PYTHON) $(KIT_TECH)/drc/run_drc.py --path=$(layout_results)/6_final.gds \
	  --topcell=$(layout_name) --run_dir=$(ROOT)/$(layout_dir)/drc --mp=$(DRC_THREADS) \
	  > $(layout_dir)/drc/drc.log 2>&1; \
	  ls $(layout_dir)/drc/*.lyrdb > /dev/null 2>&1 || { tail -n 20 $(layout_dir)/drc/drc.log; exit 1; }

# The SRAM netlists share their leaf cells, so a subcircuit that was read already is left out.
layout-lvs:
	@rm -rf $(layout_dir)/lvs && mkdir -p $(layout_dir)/lvs
	@echo "lvs $(layout_name)"
	@awk 'toupper($$1) == ".SUBCKT" { skip = seen[$$2]++ } !skip { print } toupper($$1) == ".ENDS" { skip = 0 }' \
	  $(layout_results)/6_final.cdl $(layout_cdl) > $(layout_dir)/lvs/$(layout_name).cdl
	@$(PYTHON) $(KIT_TECH)/lvs/run_lvs.py --layout=$(layout_results)/6_final.gds \
	  --netlist=$(ROOT)/$(layout_dir)/lvs/$(layout_name).cdl --topcell=$(layout_name) \
	  --run_dir=$(ROOT)/$(layout_dir)/lvs --run_mode=deep > $(layout_dir)/lvs/lvs.log 2>&1; \
	  ls $(layout_dir)/lvs/*.lvsdb > /dev/null 2>&1 || { tail -n 20 $(layout_dir)/lvs/lvs.log; exit 1; }

layout-report:
	@$(PYTHON) syn/layout_report.py --signoff $(layout_dir)

# pnr: every unit synthesized and laid out alone to GDS from the one config and unit SDC,
# PNR_JOBS at a time, without DRC and LVS, then one row of results per unit, the proof of
# every routed unit and the gate-level tests of the top from make synth. Every step runs
# even after a failure, and any failure fails the target.
PNR_UNITS ?= acq fe pay tx key hif trk cir sfd sts rrc fp
PNR_JOBS ?= 2

# At most one of the large units is laid out at a time, whatever PNR_JOBS is, because two
# together would take most of the machine's memory. The list starts and ends with them
# so that the small units share the other job slot.
PNR_LARGE := acq fp
pnr_lock := $(LAYOUT_ROOT)/large.lock

.PHONY: pnr pnr-layouts pnr-table $(addprefix pnr-,$(PNR_UNITS))

pnr:
	@status=0; \
	$(MAKE) --no-print-directory pnr-layouts || status=1; \
	$(MAKE) --no-print-directory pnr-table || status=1; \
	$(MAKE) --no-print-directory eqcheck EQ_UNITS="$(PNR_UNITS)" || status=1; \
	$(MAKE) --no-print-directory gl-test || status=1; \
	[ $$status = 0 ] || echo "pnr: a layout, row, proof or gate-level test failed"; exit $$status

pnr-layouts:
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS))

pnr-table:
	@$(PYTHON) syn/layout_report.py $(addprefix $(LAYOUT_ROOT)/npl_,$(PNR_UNITS))

# The old layout is removed before synthesis, so that a failed synthesis leaves no row or
# netlist behind for the table and the proof.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@rm -rf $(LAYOUT_ROOT)/npl_$*
	@$(MAKE) --no-print-directory synth-$*
	@mkdir -p $(LAYOUT_ROOT)
	@$(if $(filter $*,$(PNR_LARGE)),flock $(pnr_lock)) \
	  $(MAKE) --no-print-directory layout-flow LAYOUT_UNIT=$*

# eqcheck: the routed netlist of each unit against its source, with the stages of the synthesis
# run that made it, outside CI. eqcheck-<unit> takes one unit, and eqcheck-one the design that
# LAYOUT_UNIT names (the top when it is empty).
EQ_ROOT := build/eq
EQ_NETLIST ?= $(layout_results)/6_final.v
EQ_SECONDS ?= 7200
eq_dir := $(EQ_ROOT)/$(layout_name)
eq_sources := $(if $(LAYOUT_UNIT),-f rtl/npl_files.f $(call param_words,$(layout_name),$(call build_values,default),$(rtl_files)),-f rtl/npl_default.f)

EQ_UNITS ?= $(PNR_UNITS)
EQ_JOBS ?= 2

.PHONY: eqcheck eqcheck-one $(addprefix eqcheck-,$(EQ_UNITS))

# every routed unit in turn, EQ_JOBS at a time; a failed or undecided proof fails the target
eqcheck:
	@$(MAKE) --no-print-directory -k -j$(EQ_JOBS) $(addprefix eqcheck-,$(EQ_UNITS))

# the proofs of the large units take one at a time as well
$(addprefix eqcheck-,$(EQ_UNITS)): eqcheck-%:
	@mkdir -p $(EQ_ROOT)
	@$(if $(filter $*,$(PNR_LARGE)),flock $(EQ_ROOT)/large.lock) \
	  $(MAKE) --no-print-directory eqcheck-one LAYOUT_UNIT=$*

# The layout must have been made from the netlist of the last synthesis, whose stages guide
# the proof.
eqcheck-one:
	@rm -rf $(eq_dir) && mkdir -p $(eq_dir)/in
	@echo "eqcheck $(layout_name)"
	@test -f $(EQ_NETLIST) && test -d $(layout_syn)/stages \
	  || { echo "eqcheck: $(EQ_NETLIST) or the stages in $(layout_syn) missing"; exit 1; }
	@test $(layout_syn)/$(layout_name).v -ot $(EQ_NETLIST) \
	  || { echo "eqcheck: $(layout_syn) is newer than the layout of $(layout_name)"; exit 1; }
	@cp $(EQ_NETLIST) $(eq_dir)/in/net.v
	@cp -r $(layout_syn)/stages $(eq_dir)/in/stages
	@$(call eq_reference,$(layout_name),$(eq_sources),$(eq_dir)/in/ref.v) \
	  > $(eq_dir)/reference.log 2>&1 || { tail -n 20 $(eq_dir)/reference.log; exit 1; }
	@start=$$(date +%s); $(call eq_run,$(eq_dir),$(layout_name),$(EQ_SECONDS)) \
	  || { tail -n 20 $(ROOT)/$(eq_dir)/proof.log; echo "eqcheck $(layout_name): failed or undecided after $$(( $$(date +%s) - start )) s"; exit 1; }; \
	  tail -n 3 $(ROOT)/$(eq_dir)/proof.log; echo "eqcheck $(layout_name): equivalent in $$(( $$(date +%s) - start )) s"

# unit-<unit>: one unit from its RTL to a routed layout (pnr-<unit> synthesizes it first), its
# row of results and its proof
.PHONY: $(addprefix unit-,$(PNR_UNITS))

$(addprefix unit-,$(PNR_UNITS)): unit-%:
	@status=0; $(MAKE) --no-print-directory pnr-$* || status=1; \
	  $(MAKE) --no-print-directory pnr-table PNR_UNITS=$* || status=1; \
	  $(MAKE) --no-print-directory eqcheck-$* || status=1; exit $$status

# gl-test: the synthesized top from unknown values, with the PDK's cell models and the project's
# own SRAM models: the reset check, then a transmit on one instance with its record read over APB,
# outside CI. GL_BUILD=small takes the small build's netlist instead.
GL_ROOT := build/gl
GL_BUILD ?= default
gl_syn_netlist := $(ROOT)/$(SYN_ROOT)/npl_top$(if $(filter-out default,$(GL_BUILD)),_$(GL_BUILD))/npl_top.v
GL_NETLIST ?= $(gl_syn_netlist)
gl_models := $(ROOT)/dv/models/npl_sram_model.v $(ROOT)/dv/models/npl_sram_macros.v
gl_path := $(subst $(space),:,$(ROOT)/dv/tests/gl $(ROOT)/dv/tests $(ROOT)/dv/model)
gl_adc_width = $(patsubst ADC_WIDTH=%,%,$(filter ADC_WIDTH=%,$(call build_values,$(GL_BUILD))))
gl_env = $(foreach p,$(call build_values,$(GL_BUILD)),NPL_$(p))
gl_test_name := transmit_with_record

.PHONY: gl-test gl-reset-synth gl-transmit

# A missing netlist, or one older than the RTL, file lists or constraints of its build, is
# synthesized first, so that a clean checkout runs and a stale netlist is never simulated.
$(gl_syn_netlist): $(rtl_files) $(wildcard rtl/include/*.vh) rtl/npl_files.f rtl/npl_$(GL_BUILD).f syn/npl_top.sdc
	@$(MAKE) --no-print-directory synth BUILD=$(GL_BUILD)

gl-test: $(GL_NETLIST)
	@rm -rf $(GL_ROOT)
	@status=0; for step in gl-reset-synth gl-transmit; do \
	  $(MAKE) --no-print-directory $$step || status=1; done; exit $$status

# every output must be known from the second edge after the release of rst_n
gl-reset-synth: $(GL_NETLIST)
	@echo "gl-test reset ($(GL_BUILD))"
	@run=$(ROOT)/$(GL_ROOT)/reset; rm -rf $$run && mkdir -p $$run; \
	cd $$run && $(call sim_gate_plain,npl_top_reset_tb,,$(gl_models) \
	  $(ROOT)/dv/tests/top/npl_top_reset_tb.sv $(GL_NETLIST),sim.log) \
	  && grep -q '^outputs known' sim.log || { tail -n 5 sim.log; exit 1; }

gl-transmit: $(GL_NETLIST)
	@echo "gl-test $(gl_test_name) ($(GL_BUILD))"
	@run=$(ROOT)/$(GL_ROOT)/transmit; rm -rf $$run && mkdir -p $$run/$(gl_test_name); \
	( cd $$run/$(gl_test_name) && PYTHONPATH=$(gl_path) $(gl_env) \
	  NPL_SIM="$(call sim_gate_plain,npl_gl_tb,-GADC_WIDTH=$(gl_adc_width),$(gl_models) \
	    $(ROOT)/dv/tests/gl/npl_gl_tb.sv $(GL_NETLIST),simulator.log)" \
	  $(PYTHON) $(ROOT)/dv/tests/gl/test_gl.py > sim.log 2>&1; echo $$? > rc ); \
	$(PYTHON) scripts/cocotb_tests.py count $$run $(gl_test_name) \
	  && $(PYTHON) scripts/cocotb_tests.py total $$run

# acquisition target at its full count, outside the suite, on the seed set NPL_ACQ_TARGET_SEEDS
# (1 or 2 for the stated runs), and the same with the length-31 code. ACQ_LOG2L sets the chip
# spacing (2 or 3 for K = 127, 2 to 5 for K = 31, default 2 and 4), ACQ_SNR the SNR per pulse
# in dB (default -15) and ACQ_PARTS the simulations run at once.
NPL_ACQ_TARGET_SEEDS ?= 1
ACQ_LOG2L ?=
ACQ_SNR ?= -15
ACQ_PARTS ?= 3
acq_target_env = NPL_ACQ_TARGET_FULL=1 NPL_ACQ_TARGET_SEEDS=$(NPL_ACQ_TARGET_SEEDS) NPL_ACQ_TARGET_SNR=$(ACQ_SNR) \
  NPL_ACQ_TARGET_PARTS=$(ACQ_PARTS) $(if $(ACQ_LOG2L),NPL_ACQ_TARGET_LOG2L=$(ACQ_LOG2L))
.PHONY: acq-target acq-target-k31
acq-target:
	@$(acq_target_env) $(MAKE) --no-print-directory test-acq_target

acq-target-k31:
	@$(acq_target_env) NPL_ACQ_TARGET_CODE=31 $(MAKE) --no-print-directory test-acq_target

# acquisition statistic in the model at the full count, outside the suite
.PHONY: acq-bound
acq-bound:
	@NPL_ACQ_BOUND_FULL=1 $(MAKE) --no-print-directory test-acq_bound

# first-path statistic and STS check outcomes in the model at the full count, outside the suite
.PHONY: fp-bound
fp-bound:
	@NPL_FP_BOUND_FULL=1 $(MAKE) --no-print-directory test-fp_bound test-sts_bound

# timestamp error of a slip in the preamble accumulation in the model, on the full grid, outside the suite
.PHONY: slip-bound
slip-bound:
	@NPL_SLIP_BOUND_FULL=1 $(MAKE) --no-print-directory test-slip_bound

# first-path targets and STS check rates of the first-path unit alone at the full count
.PHONY: fp-unit-target-full
fp-unit-target-full:
	@NPL_FP_TARGET_FULL=1 $(MAKE) --no-print-directory test-fp_target

# first-path targets of the RX record's timestamp through npl_top at the full count, outside
# the suite: every case of top_fp in FP_TARGET_PARTS parts, at most three simulations at once
FP_TARGET_FRAMES := 200
FP_TARGET_PARTS ?= 4
FP_TARGET_JOBS ?= 3
FP_TARGET_ROOT := build/fp_target
fp_target_cases := clear_0ppm weak_0ppm clear_40ppm weak_40ppm
fp_target_jobs := $(foreach c,$(fp_target_cases),$(foreach k,$(shell seq 0 $$(( $(FP_TARGET_PARTS) - 1 ))),fp-target-part-$(c)-$(k)))
fp_target_case = $(word 1,$(subst -, ,$(patsubst fp-target-part-%,%,$(1))))
fp_target_index = $(word 2,$(subst -, ,$(patsubst fp-target-part-%,%,$(1))))

.PHONY: fp-target-full $(fp_target_jobs)
fp-target-full:
	@rm -rf $(FP_TARGET_ROOT)
	@echo "test top_fp first-path targets ($(FP_TARGET_FRAMES) frames a case, $(FP_TARGET_PARTS) parts)"
	@$(MAKE) --no-print-directory -k -j$(FP_TARGET_JOBS) $(fp_target_jobs) || true
	@$(PYTHON) dv/tests/top_fp/fp_merge.py --frames $(FP_TARGET_FRAMES) \
	  $(foreach j,$(fp_target_jobs),$(FP_TARGET_ROOT)/$(j)/top_fp/test_top_fp.first_path_$(call fp_target_case,$(j))/frames.txt)

$(fp_target_jobs):
	@k=$(call fp_target_index,$@); NPL_TOP_FP_FULL=1 \
	  NPL_TOP_FP_FRAMES=$$(( k * $(FP_TARGET_FRAMES) / $(FP_TARGET_PARTS) )):$$(( (k + 1) * $(FP_TARGET_FRAMES) / $(FP_TARGET_PARTS) )) \
	  $(MAKE) --no-print-directory TEST_ROOT=$(FP_TARGET_ROOT)/$@ job.top_fp.test_top_fp.first_path_$(call fp_target_case,$@)

# data frame error rate over three SNR points and more frames, outside the suite
.PHONY: data-fer
data-fer:
	@NPL_DATA_FER_FRAMES=20 NPL_DATA_FER_SNR=-10,-4,2 $(MAKE) --no-print-directory test-data_fer

# clock-offset target at its full count, outside the suite: clock_offset_target as PPM_PARTS
# runs of disjoint trials that are judged together, beside the other full-count tests of the folder
PPM_TRIALS := 200
PPM_PARTS ?= 3
PPM_ROOT := build/ppm_target
ppm_parts := $(shell seq 0 $$(( $(PPM_PARTS) - 1 )))
ppm_others := short_preamble_frames long_symbol_lock

.PHONY: ppm-target $(addprefix ppm-part-,$(ppm_parts)) $(addprefix ppm-other-,$(ppm_others))
ppm-target:
	@rm -rf $(PPM_ROOT)
	@echo "test ppm_target (full count, $(PPM_PARTS) parts)"
	@$(MAKE) --no-print-directory -k -j$(PPM_PARTS) $(addprefix ppm-part-,$(ppm_parts)) \
	  $(addprefix ppm-other-,$(ppm_others)) || true
	@status=0; \
	$(PYTHON) scripts/ppm_merge.py --trials $(PPM_TRIALS) $(foreach k,$(ppm_parts),\
	  $(PPM_ROOT)/part$(k)/ppm_target/test_ppm_target.clock_offset_target/frames.txt) || status=1; \
	$(PYTHON) scripts/cocotb_tests.py count $(PPM_ROOT)/others/ppm_target \
	  $(addprefix test_ppm_target.,$(ppm_others)) || status=1; \
	exit $$status

$(addprefix ppm-part-,$(ppm_parts)): ppm-part-%:
	@NPL_PPM_TARGET_FULL=1 \
	  NPL_PPM_TARGET_FRAMES=$$(( $* * $(PPM_TRIALS) / $(PPM_PARTS) )):$$(( ($* + 1) * $(PPM_TRIALS) / $(PPM_PARTS) )) \
	  $(MAKE) --no-print-directory TEST_ROOT=$(PPM_ROOT)/part$* job.ppm_target.test_ppm_target.clock_offset_target

$(addprefix ppm-other-,$(ppm_others)): ppm-other-%:
	@NPL_PPM_TARGET_FULL=1 $(MAKE) --no-print-directory TEST_ROOT=$(PPM_ROOT)/others job.ppm_target.test_ppm_target.$*

# STS check of genuine and attacked frames at 200 frames a row, outside the suite: the rows of the
# table in STS_PARTS runs side by side, each judged on its own rows
STS_ATTACK_TEST := test_sts_attacks.sts_attack_rates
STS_ATTACK_FRAMES ?= 200
STS_PARTS ?= 4
STS_ROOT := build/sts_attacks
sts_parts := $(shell seq 0 $$(( $(STS_PARTS) - 1 )))

.PHONY: sts-attacks $(addprefix sts-part-,$(sts_parts))
sts-attacks:
	@rm -rf $(STS_ROOT)
	@echo "test sts_attacks ($(STS_ATTACK_FRAMES) frames a row, $(STS_PARTS) parts)"
	@$(MAKE) --no-print-directory -k -j$(STS_PARTS) $(addprefix sts-part-,$(sts_parts)) || true
	@status=0; for k in $(sts_parts); do \
	  $(PYTHON) scripts/cocotb_tests.py count $(STS_ROOT)/part$$k/fp_target $(STS_ATTACK_TEST) || status=1; \
	done; exit $$status

$(addprefix sts-part-,$(sts_parts)): sts-part-%:
	@NPL_STS_ATTACK_FRAMES=$(STS_ATTACK_FRAMES) NPL_STS_ATTACK_PART=$*/$(STS_PARTS) \
	  $(MAKE) --no-print-directory TEST_ROOT=$(STS_ROOT)/part$* job.fp_target.$(STS_ATTACK_TEST)

# receive-front tests at their full counts, outside the suite
.PHONY: rxfront-full
rxfront-full:
	@NPL_RXFRONT_FULL=1 $(MAKE) --no-print-directory test-top_rxfront

.PHONY: rxclean-full
rxclean-full:
	@NPL_RXCLEAN_FULL=1 $(MAKE) --no-print-directory test-top_rxclean

# mutants: every row of dv/mutants/mutants.tsv in a copy of its own under build/mutants,
# less the rows of the units in MUTANTS_SKIP (comma-separated)
MUTANTS_SKIP ?=
MUTANTS_JOBS ?= $(shell nproc)
# a run folder of make test on the same tree, whose results stand for the unchanged copy
MUTANTS_BASELINE ?=
.PHONY: mutants
mutants:
	@$(PYTHON) scripts/mutants.py run -j $(MUTANTS_JOBS) $(if $(MUTANTS_SKIP),--skip-units $(MUTANTS_SKIP)) \
	  $(if $(MUTANTS_BASELINE),--baseline $(abspath $(MUTANTS_BASELINE)))

# register header
regs:
	$(PYTHON) scripts/gen_regs_h.py rtl/include sw/npl_regs.h

clean:
	rm -rf build

# ranging scenarios over many blocks, outside the suite
.PHONY: ranging-long
ranging-long:
	@NPL_RANGING_LONG=1 $(MAKE) --no-print-directory test-top_ranging

# formal: the record and transmission proofs of the round controller with the result FIFO,
# the scheduler's hand-over rules, the bounded tasks with the whole scheduler, the stop of
# one session and the slot rule at both ends of the slot length and count, all at two
# sessions, in CI
FORMAL_JOBS ?= 2
FORMAL_SLOT_POINTS ?= 8383,3 16777215,15
.PHONY: formal formal-slot formal-stop
formal:
	@$(MAKE) --no-print-directory formal-run FORMAL_DIR=build/formal FORMAL_TASKS="rec rec_reach sched_out prove reach"
	@$(MAKE) --no-print-directory formal-stop
	@$(MAKE) --no-print-directory formal-slot

formal-slot:
	@for point in $(FORMAL_SLOT_POINTS); do \
	  dir=build/formal_slot_$$(echo $$point | tr , _); \
	  echo "formal slot rule at SLOT_LEN,SLOTS $$point (SESSIONS 2)"; \
	  rm -rf $$dir; \
	  TMPDIR=/tmp $(PYTHON) scripts/formal_slot.py $$dir $(FORMAL_JOBS) --slot $$point > $$dir.log 2>&1 \
	    || { cat $$dir.log; exit 1; }; \
	  tail -n 1 $$dir.log; \
	done

formal-stop:
	@$(MAKE) --no-print-directory formal-run FORMAL_DIR=build/formal_stop FORMAL_TASKS="stop_one"

.PHONY: formal-run
formal-run:
	@rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	@echo "formal $(FORMAL_TASKS) (SESSIONS 2)"
	@cp formal/npl_rrc.sby $(FORMAL_DIR)/
	@cd $(FORMAL_DIR) && TMPDIR=/tmp sby -j $(FORMAL_JOBS) -f npl_rrc.sby $(FORMAL_TASKS) > npl_rrc.log 2>&1 \
	  || { tail -n 20 npl_rrc.log; exit 1; }
	@grep -E 'summary|DONE' $(FORMAL_DIR)/npl_rrc.log

# Melbourne-GNSS engine build
#
# lint    Verilator -Wall and slang on every rtl/*.f that has a "// top:" line.
#         That line names the top modules to check, one run per top.
# elab    Yosys elaboration of ELAB_LIST with top ELAB_TOP through read_slang,
#         with the ASAP7 fakeram macros read as black boxes from FLOW_HOME.
# test    Builds and runs every bench in BENCHES through the build and run
#         targets of dv/<bench>/Makefile, TEST_JOBS benches at a time, with
#         coverage on unless COVERAGE=0 (tb_crossing always without).
#         build-<bench> and run-<bench> do one of them.
# coverage  Line and branch coverage of rtl/ from the data of make test,
#         per unit and in total, with the exclusions of
#         dv/coverage/exclusions.txt, and the cover points of
#         dv/coverage/cover_points.txt, and tb_crossing's data from a run
#         with coverage of its own. It fails when that make test failed, on
#         missing data and below COVERAGE_MIN percent, and runs make test
#         first when a verdict is missing or older than the sources.
# mutants Applies the rows of dv/mutants/mutants.tsv (MUTANT_UNITS selects).
# formal  Runs every task of every formal/*.sby, FORMAL_JOBS tasks at a time,
#         and prints each task's result and run time. Every task has its own
#         time-out, and a task that does not pass (a failure, a time-out or
#         an undecided proof) fails the target.
# synth   OpenROAD flow synthesis of the full-size mgb_top on ASAP7 in
#         SYN_DIR, then slow-corner timing of the netlist and a summary.
# pnr     OpenROAD flow layout of each unit in PNR_UNITS on ASAP7, PNR_JOBS
#         units at a time, each in PNR_DIR/<unit>, then a summary of the
#         reports. pnr-<unit> lays out one unit. Outside CI.
# netlist-sim  Icarus simulation of the netlist from make synth, started
#         from unknown values, through reset. Outside CI.
# netlist-test  One tracking run through the top's ports on the netlist from
#         make synth (NETLIST) in Verilator, or in Icarus with
#         NETLIST_SIMULATOR=icarus, every record compared with the reference
#         model. netlist-test-rtl runs the same test on the RTL in
#         Verilator. Outside CI.
# acq-model  NumPy model of the acquisition chain: fixed-point loss against
#         floating point and the detection rate at 40 dB-Hz over ACQ_TRIALS
#         seeded trials from ACQ_SEED, requantized by ACQ_SHIFT. It takes
#         a few minutes and runs outside CI.
# acq-peaks  Detection rate of the peak statistics ACQ_VARIANTS on the same
#         fixed-point searches, ACQ_TRIALS trials for each of ACQ_SEEDS
#         seeds from ACQ_SEED, each against the cell alone by an exact
#         McNemar test, outside CI.
# acq-budget  Floating-point detection rate with each loss of the search
#         grid taken out in turn, ACQ_TRIALS trials from ACQ_SEED.
# acq-noise  ACQ_NOISE noise-only searches, one code each: the tail of the
#         cells against Gamma(4, 1/4), the lag of the largest and the
#         absent-satellite limit.
# acq     Long top-level acquisition runs outside CI: the standard search of
#         32 codes against 30 ms, 100 seeded detection trials at 40 dB-Hz
#         (ACQ_JOBS runs at a time) and 64 channels at full load while a
#         32-code search runs, the lags of the first noise peaks over eight
#         snapshots of all 32 codes and 41 bins, and the handover test on
#         seeds 1 to 5. Every search is compared with the NumPy model.
# cn0-study  Bias and spread of the loop engine's C/N0 estimate after one
#         window, by NumPy on the specified arithmetic (CN0_ARGS adds options).
# pull-in-study  Pull-in of the FLL-assisted PLL from acquisition-grade
#         starts with data bits, in floating point (PULL_IN_ARGS adds options).
# dither-study  Phase error, slope and loss of the wipe-off's carrier table
#         at fixed phases, in seconds. DITHER_ARGS=--loop adds the PLL jitter
#         of each table at carrier offsets from 0 to 700 Hz, about 30 s per
#         offset and table.
# carrier-study  One loop run of the reference model (STUDY_RUN, the
#         arguments of mgb_loop_sweep, by default the jitter run of SEED) on
#         a study build whose wipe-off takes the replica CARRIER: the table,
#         an exact replica, parts of the table's error, the earlier 16-entry
#         table or another block term of the dither (dv/model/README.md).
# jitter  The top-level jitter tests at full length, outside CI (ten minutes
#         or more each): PLL and DLL thermal-noise jitter at 45 dB-Hz against
#         theory, with the statistical error of each estimate, at the
#         Dopplers of the test jitter and at carrier offsets of 0, +3, -3,
#         +12, -12, +8000.3 and -8000.3 Hz (jitter_offset_*, PLL checked,
#         DLL reported).
# cn0-sweep  Top-level C/N0 estimates at 30 to 50 dB-Hz for every
#         integration length, static and dynamic Doppler, eight windows of
#         32 updates each against the specification's bound, outside CI.
# loop-model  The C/N0 and pull-in sweeps, the realignment, the recovery and
#         the jitter run on the reference model with the front-end model,
#         which is bit-exact with the engine, in a few minutes (SEED; 22 is
#         the top-level bench's front-end seed), outside CI.
# pull-in-sweep  Top-level pull-in from -250 to +250 Hz and -0.5 to +0.5
#         chip on the second- and third-order PLL, then the switch to
#         tracking, outside CI.

BUILD_DIR ?= build
NPROC := $(shell nproc)
SEED ?= 1

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
SBY ?= sby

LINT_LISTS := $(shell grep -l '^// top:' rtl/*.f)
LINT_WAIVERS := rtl/lint_waivers.vlt

ELAB_LIST ?= rtl/mgb.f
ELAB_TOP ?= mgb_top

BENCHES := tb_crossing tb_regs tb_prim tb_plant model tb_loop_arith tb_loop tb_corr tb_corr_reduced tb_fft tb_top

FORMAL := $(wildcard formal/*.sby)
FORMAL_JOBS ?= 2

# The benches are built with line, branch and cover-property coverage
# unless COVERAGE=0, so make coverage reads the data of make test instead of
# building and running every bench a second time. A bench folder built with
# other flags is emptied first, because the bench makefiles do not rebuild
# on a change of flags.
COVERAGE ?= 1
COVERAGE_BUILD ?= $(BUILD_DIR)
COVERAGE_ON := --coverage-line --coverage-user
COVERAGE_FLAGS = $(if $(filter 1,$(COVERAGE)),$(COVERAGE_ON))
COVERAGE_MIN ?= 90

# tb_crossing draws its stimulus from the one $urandom generator in several
# processes, whose order changes with coverage on, so with coverage it runs
# another random sequence. make test builds it without coverage, and make
# coverage builds and runs it with coverage in a folder of its own.
COVERAGE_APART := tb_crossing
COVERAGE_APART_BUILD = $(COVERAGE_BUILD)/coverage-apart
bench_flags = $(if $(filter $(1),$(COVERAGE_APART)),,$(COVERAGE_FLAGS))

# The benches' C++ goes through ccache when it is installed. A mutant copy
# shares the cache of the tree it was made from, and paths are hashed
# relative to the root of each tree, so the copy only compiles the objects
# that its changed line reaches.
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

SYN_DIR ?= $(BUILD_DIR)/syn
SYN_FLOW = cd $(SYN_DIR) && TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(SYN_DIR))

.PHONY: all lint elab test coverage formal mutants synth pnr netlist-sim netlist-test netlist-test-rtl \
  netlist-case acq-model acq-peaks acq-budget \
  acq-noise acq jitter cn0-sweep pull-in-sweep loop-model cn0-study pull-in-study dither-study carrier-study clean

all: lint test elab

lint:
	@failed=0; \
	for list in $(LINT_LISTS); do \
	  for top in $$(sed -n 's#^// top:##p' $$list); do \
	    echo "lint $$list $$top"; \
	    $(VERILATOR) --quiet --lint-only -Wall $(LINT_WAIVERS) -f $$list --top-module $$top || failed=1; \
	    $(SLANG) -q -Werror -f $$list --top $$top || failed=1; \
	  done; \
	done; \
	test $$failed -eq 0

elab:
	@test -n "$(FLOW_HOME)" || { echo "elab: FLOW_HOME must point to OpenROAD-flow-scripts"; exit 1; }
	@mkdir -p $(BUILD_DIR)/elab
	ELAB_LIST=$(ELAB_LIST) ELAB_TOP=$(ELAB_TOP) TMPDIR=/tmp \
	  $(YOSYS) -q -l $(BUILD_DIR)/elab/elab.log -c syn/elab.tcl

# Each bench folder has a Makefile with build and run targets. A run passes
# when it exits with 0 and prints PASS or a count with no failure.
# test-<bench> builds and runs one bench and writes its verdict to the file
# result in its folder. The top-level bench starts first because its build
# is the longest, and the verdicts are printed in the order of BENCHES.
TEST_JOBS ?= 4
TEST_ORDER := $(filter tb_top,$(BENCHES)) $(filter-out tb_top,$(BENCHES))

test:
	@rm -f $(foreach bench,$(BENCHES),$(abspath $(BUILD_DIR))/tests/$(bench)/result)
	@$(MAKE) --no-print-directory -k -j $(TEST_JOBS) $(addprefix test-,$(TEST_ORDER)) || true
	@passed=0; failed=0; \
	for bench in $(BENCHES); do \
	  result=$(abspath $(BUILD_DIR))/tests/$$bench/result; \
	  if [ ! -f $$result ]; then \
	    echo "FAIL $$bench (no verdict)"; failed=$$((failed + 1)); \
	  else \
	    cat $$result; \
	    if head -n 1 $$result | grep -q '^PASS '; then \
	      passed=$$((passed + 1)); \
	    else \
	      failed=$$((failed + 1)); \
	    fi; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# The old coverage data goes on a line of its own, which make -n only prints
test-%: flags-%
	@rm -rf $(abspath $(BUILD_DIR))/tests/$*/coverage
	@dir=$(abspath $(BUILD_DIR))/tests/$*; mkdir -p $$dir; \
	if ! $(MAKE) --no-print-directory -C dv/$* BUILD_DIR=$$dir COVERAGE_FLAGS="$(call bench_flags,$*)" build \
	    > $$dir/build.log 2>&1; then \
	  { echo "FAIL $* (build, see $$dir/build.log)"; tail -n 20 $$dir/build.log; } > $$dir/result; \
	elif $(MAKE) --no-print-directory -C dv/$* BUILD_DIR=$$dir SEED=$(SEED) \
	    $(if $(call bench_flags,$*),COVERAGE_DIR=$$dir/coverage) run > $$dir/run.log 2>&1 && \
	    grep -Eq '^(PASS|[0-9]+ passed, 0 failed)$$' $$dir/run.log; then \
	  echo "PASS $*: $$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$dir/run.log | tail -n 1)" > $$dir/result; \
	else \
	  { echo "FAIL $* (see $$dir/run.log)"; tail -n 30 $$dir/run.log; } > $$dir/result; \
	fi

# Coverage reads the data that make test left in each bench's folder, and
# runs make test first when a verdict is missing or older than the sources
# or a bench was built without coverage. The sources leave out the byte
# code that Python writes beside dv/acq/acq_model.py in tb_fft's run, which
# would otherwise be newer than the verdicts written before it. A failed verdict is not run again,
# so in CI a failing test costs one run. The report still prints the
# figures then, and the target fails with the benches and tests that failed.
COVERAGE_BENCHES := $(filter-out model tb_plant,$(BENCHES))
COVERAGE_SOURCES := Makefile $(shell find rtl dv -path dv/mutants -prune -o -path dv/coverage -prune -o \
  -name __pycache__ -prune -o -type f -print 2> /dev/null)

# Each folder to check, and whether its bench is built with coverage
COVERAGE_FOLDERS = $(foreach bench,$(BENCHES),$(abspath $(COVERAGE_BUILD))/tests/$(bench):$(if \
  $(filter $(bench),$(COVERAGE_APART)),off,on))
COVERAGE_APART_FOLDERS = $(foreach bench,$(COVERAGE_APART),$(abspath $(COVERAGE_APART_BUILD))/tests/$(bench):on)

coverage:
	@failed=0; \
	stale() { \
	  for entry in "$$@"; do \
	    folder=$${entry%%:*}; \
	    built=off; [ -z "$$(cat $$folder/coverage_flags 2> /dev/null)" ] || built=on; \
	    if [ ! -f $$folder/result ] || [ $$built != $${entry#*:} ] || \
	        [ -n "$$(find $(COVERAGE_SOURCES) -newer $$folder/result -print -quit)" ]; then \
	      return 0; \
	    fi; \
	  done; \
	  return 1; \
	}; \
	if stale $(foreach entry,$(COVERAGE_FOLDERS),"$(entry)"); then \
	  $(MAKE) --no-print-directory test COVERAGE=1 BUILD_DIR=$(abspath $(COVERAGE_BUILD)) || failed=1; \
	fi; \
	if stale $(foreach entry,$(COVERAGE_APART_FOLDERS),"$(entry)"); then \
	  $(MAKE) --no-print-directory $(addprefix test-,$(COVERAGE_APART)) COVERAGE=1 COVERAGE_APART= \
	    BUILD_DIR=$(abspath $(COVERAGE_APART_BUILD)); \
	fi; \
	python3 dv/coverage/report.py --build $(abspath $(COVERAGE_BUILD)) --benches $(COVERAGE_BENCHES) \
	  --verdicts $(BENCHES) $(foreach bench,$(COVERAGE_APART),--apart $(bench)=$(abspath $(COVERAGE_APART_BUILD))) \
	  --minimum $(COVERAGE_MIN) --out $(abspath $(COVERAGE_BUILD))/coverage || failed=1; \
	test $$failed -eq 0

flags-%:
	@dir=$(abspath $(BUILD_DIR))/tests/$*; \
	if [ -d $$dir ] && [ "$$(cat $$dir/coverage_flags 2> /dev/null)" != "$(call bench_flags,$*)" ]; then \
	  echo "$*: coverage flags changed, building again"; rm -rf $$dir; \
	fi; \
	mkdir -p $$dir; echo "$(call bench_flags,$*)" > $$dir/coverage_flags

build-%: flags-%
	$(MAKE) --no-print-directory -C dv/$* BUILD_DIR=$(abspath $(BUILD_DIR))/tests/$* \
	  COVERAGE_FLAGS="$(call bench_flags,$*)" build

# A run outside make test leaves its coverage data in coverage-run, apart
# from the data that make coverage reads.
run-%:
	$(MAKE) --no-print-directory -C dv/$* BUILD_DIR=$(abspath $(BUILD_DIR))/tests/$* SEED=$(SEED) \
	  $(if $(PLUSARGS),PLUSARGS="$(PLUSARGS)") $(if $(TESTS),TESTS="$(TESTS)") run

# The long runs outside CI build the top-level bench without coverage,
# which makes its runs about three times as long.
jitter cn0-sweep pull-in-sweep acq: COVERAGE = 0

JITTER_TESTS := jitter $(foreach o,0 p3 m3 p12 m12 p8000.3 m8000.3,jitter_offset_$(o))

jitter:
	$(MAKE) --no-print-directory build-tb_top COVERAGE=$(COVERAGE)
	$(MAKE) --no-print-directory run-tb_top TESTS="$(JITTER_TESTS)"

CN0_SWEEP := $(foreach p,1 2 4 5 10 20,cn0_sweep_$(p) cn0_sweep_$(p)d)
PULL_IN_SWEEP := $(foreach o,2 3,$(foreach c,n z p,pull_in_sweep_$(o)$(c)))

cn0-sweep:
	$(MAKE) --no-print-directory build-tb_top COVERAGE=$(COVERAGE)
	$(MAKE) --no-print-directory run-tb_top TESTS="$(CN0_SWEEP)"

pull-in-sweep:
	$(MAKE) --no-print-directory build-tb_top COVERAGE=$(COVERAGE)
	$(MAKE) --no-print-directory run-tb_top TESTS="$(PULL_IN_SWEEP)"

loop-model:
	$(MAKE) --no-print-directory -C dv/model BUILD=$(abspath $(BUILD_DIR))/model SEED=$(SEED) loop-model

cn0-study:
	python3 dv/tb_loop/cn0_study.py --seed $(SEED) $(CN0_ARGS)

pull-in-study:
	python3 dv/tb_loop/pull_in_study.py --seed $(SEED) $(PULL_IN_ARGS)

dither-study:
	python3 dv/tb_loop/dither_study.py --seed $(SEED) $(DITHER_ARGS)

CARRIER ?= exact

carrier-study:
	$(MAKE) --no-print-directory -C dv/model BUILD=$(abspath $(BUILD_DIR))/model SEED=$(SEED) \
	  CARRIER=$(CARRIER) $(if $(STUDY_RUN),STUDY_RUN="$(STUDY_RUN)") carrier-study

mutants:
	dv/mutants/run.sh $(MUTANT_UNITS)

# Each task of each formal/*.sby runs on its own, FORMAL_JOBS at a time, in
# the order of FORMAL_TASKS: the longest first, then any others.
FORMAL_ALL := $(foreach sby,$(FORMAL),$(addprefix $(basename $(notdir $(sby)))/, \
  $(shell sed -n '/^\[tasks\]/,/^$$/p' $(sby) | sed -e '1d' -e '/^$$/d')))
FORMAL_FIRST := mgb_correlator/visits mgb_ingest/reported mgb_correlator/progress \
  mgb_cdc_fifo/cover mgb_cdc_fifo/prove
FORMAL_TASKS ?= $(foreach task,$(FORMAL_FIRST),$(filter $(task),$(FORMAL_ALL))) \
  $(filter-out $(FORMAL_FIRST),$(FORMAL_ALL))
FORMAL_DIR = $(abspath $(BUILD_DIR))/formal
# FORMAL_OPEN=skip leaves out the tasks of formal/open_tasks.txt, which do
# not finish, and prints each as open with its reason. By default they run
# and fail the target.
FORMAL_OPEN ?= run
FORMAL_SKIPPED := $(if $(filter skip,$(FORMAL_OPEN)),$(filter $(FORMAL_TASKS), \
  $(shell sed -n 's/^\([^ #][^ ]*\) .*/\1/p' formal/open_tasks.txt)))
FORMAL_RUN := $(filter-out $(FORMAL_SKIPPED),$(FORMAL_TASKS))

formal:
	@rm -rf $(FORMAL_DIR); mkdir -p $(FORMAL_DIR); \
	start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) $(addprefix formal-task/,$(FORMAL_RUN)) || true; \
	total=$$(( $$(date +%s) - start )); \
	failed=0; \
	for entry in $(FORMAL_SKIPPED); do \
	  echo "OPEN $${entry%/*} $${entry#*/}: not run, $$(sed -n "s#^$$entry ##p" formal/open_tasks.txt)"; \
	done; \
	for entry in $(FORMAL_RUN); do \
	  name=$${entry%/*}; task=$${entry#*/}; \
	  status=$(FORMAL_DIR)/$${name}_$$task.status; \
	  read code secs < $$status 2> /dev/null || { code=missing; secs=0; }; \
	  result=$$(sed -n 's/.*\] DONE (\([A-Z]*\), rc=.*/\1/p' $(FORMAL_DIR)/$${name}_$$task.log \
	    2> /dev/null | tail -n 1); \
	  if [ "$$code" = 0 ] && [ "$$result" = PASS ]; then verdict=PASS; else verdict=FAIL; failed=$$((failed + 1)); fi; \
	  echo "$$verdict $$name $$task: $${result:-no result} in $$secs s (log $(BUILD_DIR)/formal/$${name}_$$task.log)"; \
	done; \
	echo "formal: $$failed of $(words $(FORMAL_RUN)) tasks failed, $(words $(FORMAL_SKIPPED)) open and not run, $$total s with $(FORMAL_JOBS) jobs"; \
	test $$failed -eq 0

formal-task/%:
	@name=$(patsubst %/,%,$(dir $*)); task=$(notdir $*); dir=$(FORMAL_DIR); \
	start=$$(date +%s); \
	cd formal && $(SBY) -f --prefix $$dir/$$name $$name.sby $$task > $$dir/$${name}_$$task.log 2>&1; \
	echo "$$? $$(( $$(date +%s) - start ))" > $$dir/$${name}_$$task.status

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must point to OpenROAD-flow-scripts"; exit 1; }
	@mkdir -p $(SYN_DIR)
	$(SYN_FLOW) synth
	$(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/report.tcl) RUN_LOG_NAME_STEM=synth_timing

# Units go smallest first, so the most results are in when time runs out.
# The correlator and the acquisition engine are represented by the blocks
# that hold their critical paths (doc/layout.rst).
PNR_UNITS ?= timebase ingest acq_product record codegen host corr_datapath loop acq_fft
PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_JOBS ?= 2
PNR_CORES ?= 2

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME must point to OpenROAD-flow-scripts"; exit 1; }
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || true
	python3 syn/pnr_summary.py $(PNR_DIR) $(PNR_UNITS)

# The flow runs with MAKEFLAGS cleared. Its steps must run one at a time,
# because a step's SDC is written beside its database and has no rule of its
# own, so a -j inherited from make pnr fails every unit at the floorplan.
pnr-%:
	@mkdir -p $(PNR_DIR)/$*
	@echo "pnr $*: log in $(PNR_DIR)/$*/flow.log"
	@cd $(PNR_DIR)/$* && { \
	  MAKEFLAGS= TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)/$*) \
	    UNIT=$* NUM_CORES=$(PNR_CORES) && \
	  MAKEFLAGS= TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)/$*) \
	    UNIT=$* NUM_CORES=$(PNR_CORES) run RUN_SCRIPT=$(abspath syn/pnr_timing.tcl) \
	    RUN_LOG_NAME_STEM=pnr_timing; } > flow.log 2>&1

# The netlist is the one make synth wrote. The cells are the platform's
# RVT simulation models and the RAM macros the port models in dv/netlist.
IVERILOG ?= iverilog
VVP ?= vvp
NETLIST ?= $(SYN_DIR)/results/asap7/mgb_top/base/1_2_yosys.v
NETLIST_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

netlist-sim:
	@test -n "$(FLOW_HOME)" || { echo "netlist-sim: FLOW_HOME must point to OpenROAD-flow-scripts"; exit 1; }
	@test -f $(NETLIST) || { echo "netlist-sim: no netlist at $(NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(BUILD_DIR)/netlist
	$(IVERILOG) -g2012 -o $(BUILD_DIR)/netlist/tb_netlist.vvp -s tb_netlist \
	  dv/netlist/tb_netlist.sv dv/netlist/fakeram_models.v $(NETLIST_CELLS) $(NETLIST)
	$(VVP) -n $(BUILD_DIR)/netlist/tb_netlist.vvp > $(BUILD_DIR)/netlist/sim.log 2>&1 || true
	@cat $(BUILD_DIR)/netlist/sim.log
	@grep -q '^PASS$$' $(BUILD_DIR)/netlist/sim.log

# Samples, register writes and expected records of the top-level netlist
# test, from the front-end model and the reference model
NETLIST_CASE = $(BUILD_DIR)/netlist/case
NETLIST_BLOCKS ?= 20
NETLIST_CASE_SOURCES = dv/netlist/netlist_case.cpp dv/model/mgb_model.cpp \
  dv/model/mgb_model_loop.cpp dv/plant/mgb_fe_model.cpp

netlist-case:
	@mkdir -p $(NETLIST_CASE)
	c++ -O2 -std=c++17 -Idv/model -I$$($(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd \
	  -o $(BUILD_DIR)/netlist/netlist_case $(NETLIST_CASE_SOURCES)
	$(BUILD_DIR)/netlist/netlist_case $(NETLIST_CASE) $(NETLIST_BLOCKS)

netlist-test-rtl: netlist-case
	$(VERILATOR) --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	  --x-assign unique --x-initial unique --top-module tb_netlist_top -f rtl/mgb.f \
	  dv/netlist/tb_netlist_top.sv -CFLAGS -O1 --Mdir $(BUILD_DIR)/netlist/rtl -o Vtb_netlist_top
	$(BUILD_DIR)/netlist/rtl/Vtb_netlist_top +case=$(NETLIST_CASE) +verilator+rand+reset+2 \
	  > $(BUILD_DIR)/netlist/test-rtl.log 2>&1 || true
	@cat $(BUILD_DIR)/netlist/test-rtl.log
	@grep -q '^PASS$$' $(BUILD_DIR)/netlist/test-rtl.log

# The netlist test runs in Verilator by default, because Icarus is too slow
# on the full netlist (doc/layout.rst). NETLIST_SIMULATOR=icarus runs it in
# Icarus with the same files.
NETLIST_SIMULATOR ?= verilator
NETLIST_JOBS ?= 4

netlist-test: netlist-case
	@test -n "$(FLOW_HOME)" || { echo "netlist-test: FLOW_HOME must point to OpenROAD-flow-scripts"; exit 1; }
	@test -f $(NETLIST) || { echo "netlist-test: no netlist at $(NETLIST), run make synth first"; exit 1; }
ifeq ($(NETLIST_SIMULATOR),icarus)
	$(IVERILOG) -g2012 -o $(BUILD_DIR)/netlist/tb_netlist_top.vvp -s tb_netlist_top \
	  dv/netlist/tb_netlist_top.sv dv/netlist/fakeram_models.v $(NETLIST_CELLS) $(NETLIST)
	$(VVP) -n $(BUILD_DIR)/netlist/tb_netlist_top.vvp +case=$(NETLIST_CASE) \
	  > $(BUILD_DIR)/netlist/test.log 2>&1 || true
else
	$(VERILATOR) --binary --timing -j $(NETLIST_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  -Wno-TIMESCALEMOD -Wno-SPECIFYIGN --x-assign unique --x-initial unique \
	  --top-module tb_netlist_top --output-split 20000 -CFLAGS -O0 \
	  dv/netlist/tb_netlist_top.sv dv/netlist/fakeram_models.v $(NETLIST_CELLS) $(NETLIST) \
	  --Mdir $(BUILD_DIR)/netlist/gates -o Vtb_netlist_top
	$(BUILD_DIR)/netlist/gates/Vtb_netlist_top +case=$(NETLIST_CASE) +verilator+rand+reset+2 \
	  > $(BUILD_DIR)/netlist/test.log 2>&1 || true
endif
	@cat $(BUILD_DIR)/netlist/test.log
	@grep -q '^PASS$$' $(BUILD_DIR)/netlist/test.log

ACQ_TRIALS ?= 1000
ACQ_SHIFT ?= 2
ACQ_JOBS ?= 3
ACQ_SEEDS ?= 4
# The model studies draw their trials from seeds 101 on, apart from the
# testbench trials of make acq.
ACQ_SEED ?= 101

acq-model:
	python3 dv/acq/acq_study.py --trials $(ACQ_TRIALS) --seed $(ACQ_SEED) --shift $(ACQ_SHIFT)

ACQ_VARIANTS ?= cell,previous_bin,lag_half,lag_pair,both_bins_half,both_bins_full,coherent_or_single

acq-peaks:
	python3 dv/acq/peak_study.py --trials $(ACQ_TRIALS) --seed $(ACQ_SEED) --seeds $(ACQ_SEEDS) \
	  --shift $(ACQ_SHIFT) --jobs $(ACQ_JOBS) --variants $(ACQ_VARIANTS)

acq-budget:
	python3 dv/acq/acq_study.py --budget --trials $(ACQ_TRIALS) --seed $(ACQ_SEED) --jobs $(ACQ_JOBS)

ACQ_NOISE ?= 64

acq-noise:
	python3 dv/acq/acq_study.py --noise --trials $(ACQ_NOISE) --seed $(ACQ_SEED) --shift $(ACQ_SHIFT) \
	  --jobs $(ACQ_JOBS)

acq: build-tb_top
	dv/acq/run_acq.sh $(abspath $(BUILD_DIR))/tests/tb_top/obj/Vtb_top $(abspath $(BUILD_DIR))/acq \
	  $(ACQ_JOBS) $(SEED)

clean:
	rm -rf $(BUILD_DIR)

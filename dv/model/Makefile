# Stand-alone self-checks of the reference model

ROOT  ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/model
BUILD ?= $(BUILD_DIR)
SEEDS ?= 200

SOURCES := $(ROOT)/dv/model/mgb_model.cpp $(ROOT)/dv/model/mgb_model_loop.cpp \
           $(ROOT)/dv/model/mgb_model_selftest.cpp

VROOT := $(shell verilator --getenv VERILATOR_ROOT 2> /dev/null)
WINDOWS ?= 8
SEED ?= 1

.PHONY: test build run clean sweep pull-sweep realign recovery jitter loop-model carrier-study

build: $(BUILD)/mgb_model_selftest

$(BUILD)/mgb_model_selftest: $(SOURCES) $(wildcard $(ROOT)/dv/model/*.h)
	mkdir -p $(BUILD)
	g++ -O2 -std=c++17 -Wall -Wextra -o $@ $(SOURCES)

test: build run

run:
	$(BUILD)/mgb_model_selftest $(SEEDS)

# C/N0 sweep of the hardware loops on the model and the front-end model, every
# integration length with static and dynamic Doppler; a case that fails its
# bound fails the target
$(BUILD)/mgb_loop_sweep: $(ROOT)/dv/model/mgb_loop_sweep.cpp $(ROOT)/dv/model/mgb_model.cpp \
    $(ROOT)/dv/model/mgb_model_loop.cpp $(ROOT)/dv/plant/mgb_fe_model.cpp $(wildcard $(ROOT)/dv/model/*.h)
	mkdir -p $(BUILD)
	g++ -O2 -std=c++17 -Wall -Wextra -I$(ROOT)/dv/model -I$(VROOT)/include/vltstd -o $@ \
	  $(ROOT)/dv/model/mgb_loop_sweep.cpp $(ROOT)/dv/model/mgb_model.cpp $(ROOT)/dv/model/mgb_model_loop.cpp \
	  $(ROOT)/dv/plant/mgb_fe_model.cpp

sweep: $(BUILD)/mgb_loop_sweep
	@failed=0; \
	for p in 1 2 4 5 10 20; do \
	  for d in 0 1; do $(BUILD)/mgb_loop_sweep $$p $$d $(WINDOWS) $(SEED) || failed=1; done; \
	done; \
	test $$failed -eq 0

# realignment from every offset of 4- and 5-period integrations
realign: $(BUILD)/mgb_loop_sweep
	@failed=0; \
	for n in 4 5; do $(BUILD)/mgb_loop_sweep realign $$n $(SEED) || failed=1; done; \
	test $$failed -eq 0

# loss of lock and recovery
recovery: $(BUILD)/mgb_loop_sweep
	$(BUILD)/mgb_loop_sweep recovery $(SEED)

# the runs of the jitter tests: the Dopplers of jitter, then every satellite at each
# carrier offset of JITTER_OFFSETS (jitter_offset_*); SEED 22 is the seed of the
# top-level bench's front end. At 2.048 Msps 8000 Hz advances the carrier by a whole
# number of quarter cycles per block, and the 0.3 Hz lets the phase drift slowly
# across the table.
JITTER_OFFSETS ?= 0 3 -3 12 -12 8000.3 -8000.3

jitter: $(BUILD)/mgb_loop_sweep
	@failed=0; \
	for offset in test $(JITTER_OFFSETS); do \
	  $(BUILD)/mgb_loop_sweep jitter $(SEED) $$offset || failed=1; \
	done; \
	test $$failed -eq 0

# pull-in sweep of the same kind: both PLL orders, code errors of -0.5, 0 and +0.5 chip
pull-sweep: $(BUILD)/mgb_loop_sweep
	@failed=0; \
	for o in 2 3; do \
	  for c in -0.5 0 0.5; do $(BUILD)/mgb_loop_sweep pull $$o $$c $(SEED) || failed=1; done; \
	done; \
	test $$failed -eq 0

# every run above; each prints its cases and a pass count
loop-model:
	@failed=0; \
	for t in sweep pull-sweep realign recovery jitter; do \
	  $(MAKE) --no-print-directory $$t || failed=1; \
	done; \
	test $$failed -eq 0

# Carrier-table study: the loop runs on a copy of the model whose wipe-off calls
# study_wipe() of mgb_carrier_study.cpp, which takes the replica CARRIER. The
# copy is made here so that the model the testbenches use has no study switch,
# and the build fails if the copy lost its table lines or gained no hook.
STUDY := $(BUILD)/carrier-study
CARRIER ?= exact
STUDY_RUN ?= jitter $(SEED)

$(STUDY)/mgb_loop_sweep: $(ROOT)/dv/model/mgb_carrier_study.cpp $(ROOT)/dv/model/mgb_loop_sweep.cpp \
    $(ROOT)/dv/model/mgb_model.cpp $(ROOT)/dv/model/mgb_model_loop.cpp $(ROOT)/dv/plant/mgb_fe_model.cpp \
    $(wildcard $(ROOT)/dv/model/*.h)
	mkdir -p $(STUDY)
	sed -e 's/^\( *\)wipe_i\[lane\] = level_i \* kCosTable\[k\] + level_q \* kSinTable\[k\];/\1study_wipe(level_i, level_q, ch.phi, n, block, wipe_i[lane], wipe_q[lane]);/' \
	  -e '/^ *wipe_q\[lane\] = level_q \* kCosTable\[k\] - level_i \* kSinTable\[k\];/d' \
	  -e 's/^namespace mgb {$$/namespace mgb {\nvoid study_wipe(int, int, uint64_t, int, uint64_t, int \&, int \&);/' \
	  $(ROOT)/dv/model/mgb_model.cpp > $(STUDY)/mgb_model_study.cpp
	test $$(grep -c 'study_wipe(' $(STUDY)/mgb_model_study.cpp) -eq 2
	! grep -q 'kCosTable\[k\]' $(STUDY)/mgb_model_study.cpp
	g++ -O2 -std=c++17 -Wall -Wextra -Wno-unused-variable -I$(ROOT)/dv/model -I$(VROOT)/include/vltstd -o $@ \
	  $(ROOT)/dv/model/mgb_carrier_study.cpp $(ROOT)/dv/model/mgb_loop_sweep.cpp $(STUDY)/mgb_model_study.cpp \
	  $(ROOT)/dv/model/mgb_model_loop.cpp $(ROOT)/dv/plant/mgb_fe_model.cpp

carrier-study: $(STUDY)/mgb_loop_sweep
	MGB_CARRIER=$(CARRIER) $(STUDY)/mgb_loop_sweep $(STUDY_RUN)

clean:
	rm -rf $(BUILD)

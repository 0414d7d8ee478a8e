# Top-level testbench

ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/tb_top
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
SEED      ?= 1
TESTS     ?=
PLUSARGS  ?=

# Coverage instrumentation, off by default, and the folder of the data of a run
COVERAGE_FLAGS ?=
COVERAGE_DIR ?= $(BUILD_DIR)/coverage-run

OBJ := $(BUILD_DIR)/obj

.PHONY: test build run

test: build run

# Every task of the bench carries a no_inline_task metacomment, so each test
# is compiled as a function of its own instead of being inlined into one
# very large function. A new task needs the same line. Verilator warns
# (IMPURE) on such a task because it reads and writes the module's
# variables. The warning is off because the tasks run as coroutines and the
# tests give the same verdicts as with the tasks inlined.
# Verilator's gate optimization is off. On the inlined bench it took most of
# the verilation time, and the tests run as fast without it.
# Each compiler process stays under about 1 GB, so BUILD_JOBS compiles run
# at once, one per core by default.
BUILD_JOBS ?= $(JOBS)

build:
	mkdir -p $(OBJ)
	cd $(ROOT) && $(VERILATOR) --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE \
	  --x-assign unique --x-initial unique -fno-gate --output-split 20000 --top-module tb_top $(COVERAGE_FLAGS) \
	  -f dv/tb_top/bench.f -CFLAGS "-I$(ROOT)/dv/model" --Mdir $(OBJ) -o Vtb_top
	$(MAKE) -C $(OBJ) -f Vtb_top.mk -j $(BUILD_JOBS) OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2

run:
	SEED=$(SEED) TESTS="$(TESTS)" COVERAGE_DIR="$(COVERAGE_DIR)" bash $(ROOT)/dv/tb_top/run_tests.sh $(OBJ)/Vtb_top $(BUILD_DIR)/logs $(JOBS) \
	  $(PLUSARGS)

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

# The test sequences are inlined into one very large generated file, which
# takes over ten minutes at -O2 and can exhaust memory. Files over 4 MB are
# compiled at -O0 with the generated precompiled header, the rest at -O2,
# except the run-once setup code of the Slow files, which is compiled at -O0
# because at -Os its coverage tables took over six minutes.
# Verilator's gate optimization is off because it took about seven of the
# seven and a half minutes of verilation on this bench, and the tests run as
# fast without it.
VROOT = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
BIG_FLAGS = -I. -I$(VROOT)/include -I$(VROOT)/include/vltstd -I$(ROOT)/dv/model \
  -DVERILATOR=1 -DVM_COVERAGE=$(if $(strip $(COVERAGE_FLAGS)),1,0) -DVM_SC=0 -DVM_TIMING=1 -DVM_TRACE=0 -DVM_TRACE_FST=0 \
  -DVM_TRACE_VCD=0 -DVM_TRACE_SAIF=0 -DVM_VPI=0 -DVL_TIME_CONTEXT -faligned-new \
  -fcf-protection=none -w -fcoroutines -O0 -include Vtb_top__pch.h

build:
	mkdir -p $(OBJ)
	cd $(ROOT) && $(VERILATOR) --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique -fno-gate --output-split 20000 --top-module tb_top $(COVERAGE_FLAGS) \
	  -f dv/tb_top/bench.f -CFLAGS "-O2 -I$(ROOT)/dv/model" --Mdir $(OBJ) -o Vtb_top
	$(MAKE) -C $(OBJ) -f Vtb_top.mk Vtb_top__pch.h.fast.gch Vtb_top__pch.h.slow.gch
	cd $(OBJ) && for f in $$(find . -maxdepth 1 -name 'Vtb_top*.cpp' -size +4M); do \
	  $(OBJCACHE) c++ $(BIG_FLAGS) -c $$(basename $$f) -o $$(basename $${f%.cpp}).o || exit 1; \
	done
	$(MAKE) -C $(OBJ) -f Vtb_top.mk -j 4 OPT_SLOW=-O0

run:
	SEED=$(SEED) TESTS="$(TESTS)" COVERAGE_DIR="$(COVERAGE_DIR)" bash $(ROOT)/dv/tb_top/run_tests.sh $(OBJ)/Vtb_top $(BUILD_DIR)/logs $(JOBS) \
	  $(PLUSARGS)

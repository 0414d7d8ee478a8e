# FFT unit testbench (Verilator)

ROOT      ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/tb_fft
BUILD     ?= $(BUILD_DIR)
PLUSARGS  ?=
SEED      ?= 1

# Coverage instrumentation, off by default, and the folder of the data of a run
COVERAGE_FLAGS ?=
COVERAGE_DIR ?= $(BUILD_DIR)/coverage-run
COVERAGE_ARG = $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/run.dat)

# Vectors come from the acquisition model, with the arithmetic of the FFT
# section of the acquisition document.
VECTORS   ?= $(BUILD)/vectors
VECTOR_SCRIPT ?= $(ROOT)/dv/acq/fft_vectors.py

# the FFT's own files in the order of rtl/acq.f
RTL := $(ROOT)/rtl/prim/mgb_ram_sp.sv \
       $(addprefix $(ROOT)/rtl/acq/,mgb_acq_fft_pkg.sv mgb_acq_fft_table_pkg.sv \
         mgb_acq_fft_delay.sv mgb_acq_fft_butterfly.sv mgb_acq_fft_twiddle.sv mgb_acq_fft.sv)
BENCH := $(ROOT)/dv/tb_fft/tb_fft.sv
CXX_SOURCES := $(ROOT)/dv/tb_fft/tb_fft_dpi.cpp

# An elaboration $error of the design's own parameter checks stays fatal,
# as it is in lint and synthesis
VERILATOR_FLAGS := --binary --timing --assert -j 2 --top-module tb_fft $(COVERAGE_FLAGS) \
                   --x-assign unique --x-initial unique \
                   -Wno-fatal -Werror-USERERROR -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
                   -CFLAGS "-O2 -std=c++17"

.PHONY: all build vectors run test clean

all: test

$(BUILD)/Vtb_fft: $(RTL) $(BENCH) $(CXX_SOURCES)
	mkdir -p $(BUILD)
	verilator $(VERILATOR_FLAGS) --Mdir $(BUILD) -o Vtb_fft \
	  $(ROOT)/rtl/lint_waivers.vlt $(RTL) $(BENCH) $(CXX_SOURCES)

build: $(BUILD)/Vtb_fft

vectors:
	python3 $(VECTOR_SCRIPT) $(VECTORS) --seed $(SEED)

# random initial state in every flop and RAM model; assertion failures are
# counted per test instead of stopping the run
RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+error+limit+1000000

run: vectors
	$(if $(COVERAGE_DIR),mkdir -p $(COVERAGE_DIR))
	$(BUILD)/Vtb_fft $(RUNFLAGS) +vectors=$(VECTORS) $(COVERAGE_ARG) $(PLUSARGS)

test: $(BUILD)/Vtb_fft run

clean:
	rm -rf $(BUILD)

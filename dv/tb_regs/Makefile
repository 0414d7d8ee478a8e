# Register header check: mgb_regs.h against the packages, the interface tables and mgb_host,
# and against the register map of the interface document

ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/tb_regs
VERILATOR ?= verilator
VERILATOR_JOBS ?= 2

# Coverage instrumentation, off by default, and the folder of the data of a run
COVERAGE_FLAGS ?=
COVERAGE_DIR ?= $(BUILD_DIR)/coverage-run
COVERAGE_ARG = $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/run.dat)
HEADER_DIR ?= $(ROOT)/sw/include
HEADER    := $(HEADER_DIR)/mgb_regs.h
TABLE     := $(BUILD_DIR)/mgb_regs_table.inc

SOURCES := \
  $(ROOT)/rtl/mgb_pkg.sv \
  $(ROOT)/rtl/acq/mgb_acq_pkg.sv \
  $(ROOT)/rtl/loop/mgb_loop_pkg.sv \
  $(ROOT)/rtl/host/mgb_host_pkg.sv \
  $(ROOT)/rtl/host/mgb_host_counter.sv \
  $(ROOT)/rtl/host/mgb_host_status.sv \
  $(ROOT)/rtl/host/mgb_host_signals.sv \
  $(ROOT)/rtl/host/mgb_host_profiles.sv \
  $(ROOT)/rtl/host/mgb_host_code_mem.sv \
  $(ROOT)/rtl/host/mgb_host_acq.sv \
  $(ROOT)/rtl/host/mgb_host_axil.sv \
  $(ROOT)/rtl/host/mgb_host_write.sv \
  $(ROOT)/rtl/host/mgb_host_stage.sv \
  $(ROOT)/rtl/host/mgb_host_time.sv \
  $(ROOT)/rtl/host/mgb_host_rings.sv \
  $(ROOT)/rtl/host/mgb_host_channels.sv \
  $(ROOT)/rtl/host/mgb_host.sv \
  $(ROOT)/dv/tb/mgb_axil_if.sv \
  $(ROOT)/dv/tb/mgb_axil_bfm.sv \
  $(ROOT)/dv/tb_regs/tb_regs.sv \
  $(ROOT)/dv/tb_regs/tb_regs.c

.PHONY: test build run clean

test: build run

# The header against the interface document's register map first, then the bench
run:
	$(if $(COVERAGE_DIR),mkdir -p $(COVERAGE_DIR))
	python3 $(ROOT)/dv/tb_regs/check_interface.py --header $(HEADER) --document $(ROOT)/doc/interface.rst
	$(BUILD_DIR)/tb_regs $(COVERAGE_ARG)

build: $(BUILD_DIR)/tb_regs

# Every object-like MGB_ macro of the header goes into the table
$(TABLE): $(HEADER)
	mkdir -p $(BUILD_DIR)
	sed -n 's/^#define \(MGB_[A-Z0-9_]*\)[ \t].*/MGB_ENTRY(\1)/p' $< > $@

$(BUILD_DIR)/tb_regs: $(SOURCES) $(wildcard $(ROOT)/dv/tb_regs/*.svh) $(HEADER) $(TABLE)
	$(VERILATOR) --binary --timing --assert -j $(VERILATOR_JOBS) -Wno-fatal --top-module tb_regs $(COVERAGE_FLAGS) \
	  -I$(ROOT)/dv/tb_regs \
	  -CFLAGS "-O1 -I$(HEADER_DIR) -I$(BUILD_DIR)" \
	  --Mdir $(BUILD_DIR)/obj -o $(BUILD_DIR)/tb_regs $(SOURCES)

clean:
	rm -rf $(BUILD_DIR)

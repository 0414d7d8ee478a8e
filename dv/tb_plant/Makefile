# Plant and BFM self-test

ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/tb_plant
BUILD ?= $(BUILD_DIR)
VERILATOR ?= verilator

SOURCES := \
  $(ROOT)/dv/tb/mgb_fe_pkg.sv \
  $(ROOT)/dv/tb/mgb_fe_model.sv \
  $(ROOT)/dv/tb/mgb_axil_if.sv \
  $(ROOT)/dv/tb/mgb_axil_bfm.sv \
  $(ROOT)/dv/tb/mgb_axi_if.sv \
  $(ROOT)/dv/tb/mgb_axi_mem.sv \
  $(ROOT)/dv/tb_plant/tb_plant_regs.sv \
  $(ROOT)/dv/tb_plant/tb_plant.sv \
  $(ROOT)/dv/plant/mgb_fe_model.cpp

.PHONY: test build run clean

test: build run

run:
	$(BUILD)/tb_plant

build: $(BUILD)/tb_plant

$(BUILD)/tb_plant: $(SOURCES)
	mkdir -p $(BUILD)
	$(VERILATOR) --binary --timing --assert -j 0 -Wno-fatal --top-module tb_plant \
	  -CFLAGS "-O2" --Mdir $(BUILD)/obj -o $(BUILD)/tb_plant $(SOURCES)

clean:
	rm -rf $(BUILD)

# Every protocol fault must stop the simulation with its own assertion
VIOLATIONS := axil_aw_hold:a_aw_stable axil_reset_valid:a_reset_idle axi_shape:a_aw_shape \
  axi_align:a_aw_aligned axi_strobe:a_w_strobe axi_w_hold:a_w_stable axi_wlast:a_w_last

.PHONY: negative
negative: build
	@failed=0; for item in $(VIOLATIONS); do \
	  case=$${item%%:*}; assertion=$${item##*:}; \
	  if $(BUILD)/tb_plant +violate=$$case > $(BUILD)/violate_$$case.log 2>&1; then \
	    echo "FAIL $$case: simulation passed"; failed=$$((failed + 1)); \
	  elif ! grep -q "Assertion failed in .*\.$$assertion" $(BUILD)/violate_$$case.log; then \
	    echo "FAIL $$case: $$assertion did not fire"; failed=$$((failed + 1)); \
	  else echo "pass $$case: $$assertion"; fi; \
	done; \
	echo "negative: $$(( $(words $(VIOLATIONS)) - failed )) passed, $$failed failed"; test $$failed -eq 0

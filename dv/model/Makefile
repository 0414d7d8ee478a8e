# Stand-alone self-checks of the reference model

ROOT  ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/model
BUILD ?= $(BUILD_DIR)
SEEDS ?= 200

SOURCES := $(ROOT)/dv/model/mgb_model.cpp $(ROOT)/dv/model/mgb_model_loop.cpp \
           $(ROOT)/dv/model/mgb_model_selftest.cpp

.PHONY: test build run clean

build: $(BUILD)/mgb_model_selftest

$(BUILD)/mgb_model_selftest: $(SOURCES) $(wildcard $(ROOT)/dv/model/*.h)
	mkdir -p $(BUILD)
	g++ -O2 -std=c++17 -Wall -Wextra -o $@ $(SOURCES)

test: build run

run:
	$(BUILD)/mgb_model_selftest $(SEEDS)

clean:
	rm -rf $(BUILD)

# OpenROAD flow configuration for mgb_top on ASAP7

MGB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = mgb_top
export DESIGN_NICKNAME = mgb_top

# Sources
# The file list is read from rtl/mgb.f, following its -f lines, so the
# flow always synthesizes what lint and elaboration check.
mgb_file_list = $(foreach entry,$(shell sed -e 's#//.*##' $(MGB_ROOT)/$(1)), \
  $(if $(filter -f,$(entry)),, \
    $(if $(filter %.f,$(entry)),$(call mgb_file_list,$(entry)),$(MGB_ROOT)/$(entry))))

export VERILOG_FILES = $(strip $(call mgb_file_list,rtl/mgb.f))
ifeq ($(VERILOG_FILES),)
  $(error syn/config.mk: no sources found in $(MGB_ROOT)/rtl/mgb.f)
endif
export VERILOG_DEFINES = -D SYNTHESIS
export SDC_FILE = $(MGB_ROOT)/syn/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Corners
# Setup is signed off at the slow corner and hold at the fast one.
export CORNER = WC
export CORNERS = WC BC

# RAM macros
# These are the shapes that the RAM wrappers build for the default
# configuration: sample ring, channel context, record queue and code memory,
# channel configuration and acquisition results, NCO commands, and the
# acquisition engine's snapshot, code spectrum, sums and FFT delay lines.
MGB_MACROS = fakeram_256x64 fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 \
  fakeram7_2048x39 fakeram_256x128 fakeram7_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(MGB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MGB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 40
export MACRO_PLACE_HALO = 2 2

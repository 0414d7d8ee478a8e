# OpenROAD flow configuration for mgb_top and its units on ASAP7
#
# UNIT selects the block: top (the default, the full design) or one of the
# units below, which make pnr lays out one by one.

MGB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

UNIT ?= top

# Units
# Each unit is its own RTL module at the default configuration, except the
# large ones, which get a wrapper in syn/units with a reduced mgb_cfg_t.
# Blocks are modules inside a large unit whose size mgb_cfg_t does not set
# (the correlator datapath, the code NCO, the acquisition product and FFT),
# laid out on their own.
MGB_UNITS = timebase ingest record host codegen loop correlator acq
MGB_REDUCED_UNITS = correlator
MGB_BLOCKS = corr_datapath codegen_phase acq_product acq_fft

ifeq ($(UNIT),top)
  MGB_DESIGN = mgb_top
else ifneq ($(filter $(UNIT),$(MGB_REDUCED_UNITS)),)
  MGB_DESIGN = mgb_$(UNIT)_reduced
else ifneq ($(filter $(UNIT),$(MGB_UNITS) $(MGB_BLOCKS)),)
  MGB_DESIGN = mgb_$(UNIT)
else
  $(error syn/config.mk: unknown UNIT $(UNIT), expected top or one of $(MGB_UNITS) $(MGB_BLOCKS))
endif

export PLATFORM = asap7
export DESIGN_NAME = $(MGB_DESIGN)
export DESIGN_NICKNAME = $(MGB_DESIGN)

# Sources
# The file list is read from rtl/mgb.f, following its -f lines, so the
# flow always synthesizes what lint and elaboration check.
# The flow exports every variable, which expands this one with no argument,
# so an empty argument gives an empty list.
mgb_file_list = $(if $(1),$(foreach entry,$(shell sed -e 's#//.*##' $(MGB_ROOT)/$(1)), \
  $(if $(filter -f,$(entry)),, \
    $(if $(filter %.f,$(entry)),$(call mgb_file_list,$(entry)),$(MGB_ROOT)/$(entry)))))

export VERILOG_FILES = $(strip $(call mgb_file_list,rtl/mgb.f) \
  $(if $(filter $(UNIT),$(MGB_REDUCED_UNITS)),$(MGB_ROOT)/syn/units/$(MGB_DESIGN).sv))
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
# Setup and hold are signed off at both corners.
export CORNER = WC
export CORNERS = WC BC

# RAM macros
# These are the shapes that the RAM wrappers build for the default
# configuration: sample ring, channel context, record queue and code memory,
# channel configuration and acquisition results, NCO commands, and the
# acquisition engine's snapshot, code spectrum, sums and FFT delay lines.
# Every unit reads them all and places the ones it instantiates.
MGB_MACROS = fakeram_256x64 fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 \
  fakeram7_2048x39 fakeram_256x128 fakeram7_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(MGB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MGB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
# The acquisition product holds a 2048 x 39 RAM that is 167 um tall, so its
# core is sized for the macro, not for its cells.
ifeq ($(UNIT),acq_product)
  export CORE_UTILIZATION ?= 12
endif
# The spectrum RAM's clock pin is reached through the macro's latency
# buffers and the RAM asks for 50 ps of hold, so its address paths from
# local flops came out of routing 10 ps short at BC with the hold repair
# aimed at zero. The repair after clock tree synthesis and global routing
# aims 30 ps past zero instead to leave room for the routed wires.
ifeq ($(UNIT),acq_product)
  export HOLD_SLACK_MARGIN ?= 30
endif
# The host on its own has 6,451 ports, which need a die perimeter of about
# 620 um on M4 and M5. At 40 % its die is 428 um around, so the pins decide
# its size.
ifeq ($(UNIT),host)
  export CORE_UTILIZATION ?= 15
endif
export CORE_UTILIZATION ?= 40
export MACRO_PLACE_HALO = 2 2

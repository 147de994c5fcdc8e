# Layout of one Tejat-WAF unit at layout size on ASAP7: make ... TJW_UNIT=ingress
TJW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
TJW_UNIT ?= ingress

export PLATFORM    = asap7
export DESIGN_NAME = tjw_$(TJW_UNIT)
export DESIGN_NICKNAME = $(TJW_UNIT)

# The gate netlist comes in through SYNTH_NETLIST_FILES, so the sources are listed for reference only
export VERILOG_FILES = $(TJW_ROOT)/rtl/tjw_$(TJW_UNIT).v
export VERILOG_INCLUDE_DIRS = $(TJW_ROOT)/rtl
export SDC_FILE = $(TJW_ROOT)/syn/tjw_waf.sdc

# Slow corner for optimization, fast corner for hold
export CORNER  = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Every macro the RAM wrapper can pick
TJW_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
             fakeram7_128x64 fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeram_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(TJW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TJW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan and placement. The byte arbiter is a few hundred cells behind 2,525 pins, so its
# outline is set by the pins and not by the utilization.
ifeq ($(TJW_UNIT),byte_arbiter)
export DIE_AREA  = 0 0 70 70
export CORE_AREA = 2 2 68 68
else
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif
export PLACE_DENSITY = 0.55

# Hold is repaired to 10 ps over zero, to cover the step from estimated to extracted wires
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0


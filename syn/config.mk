# Akagera-SLC layout settings

AKG_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= akg_slc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Sources and build parameters
# AKG_PARAMS takes the build's NAME=VALUE list, and the RTL defaults are the
# large build. The layout reads the gate netlist of SYNTH_NETLIST_FILES, and
# the sources below only name what that netlist was built from.
AKG_PARAMS ?=
export VERILOG_FILES = $(addprefix $(AKG_HOME)/,$(shell sed -e 's/\#.*//' $(AKG_HOME)/rtl/akg_slc.f))
export VERILOG_INCLUDE_DIRS = $(AKG_HOME)/rtl
export VERILOG_DEFINES = -D AKG_SRAM_MACROS
export VERILOG_TOP_PARAMS = $(subst =, ,$(AKG_PARAMS))
export SDC_FILE = $(AKG_HOME)/syn/akg_slc.sdc

# Platform macros behind the RAM wrappers
AKG_MACROS = $(sort $(basename $(notdir $(wildcard $(AKG_HOME)/syn/macros/*.v))))
export ADDITIONAL_LEFS = $(foreach macro,$(AKG_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(AKG_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for synthesis, slow and fast corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The macros get 10 um halos. With 2 um the router left several hundred
# spacing faults and shorts at the macro pins of the replacement unit.
export CORE_UTILIZATION ?= 40
export MACRO_PLACE_HALO = 10 10

# Keep M5 tracks off the macro pins
export POST_MACRO_PLACE_TCL = $(AKG_HOME)/syn/pnr_macro_shift.tcl

# Timing repair
# Hold is repaired to 10 ps, so that the extracted layout keeps a margin over
# the repair step's own estimate of the wires.
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN ?= 10

# Stock OpenROAD flow settings for ucs_trace on ASAP7 at its default parameters: capture and
# replay memories of 1,024 entries of 96 bits, each tiled by the RAM wrapper from twelve
# fakeram7_256x32 macros. Paths follow this file, so a clean clone builds as it is.
UCS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

export PLATFORM = asap7
export DESIGN_NAME = ucs_trace
export DESIGN_NICKNAME = ucs_trace

export VERILOG_FILES = $(addprefix $(UCS_ROOT)/,$(filter %.v,$(file < $(UCS_ROOT)/rtl/trace.f)))
export VERILOG_INCLUDE_DIRS = $(UCS_ROOT)/rtl/include
# The wrapper instantiates the macros instead of its behavioural array.
export VERILOG_DEFINES = -D UCS_RAM_MACROS
export ADDITIONAL_LEFS = $(FLOW_HOME)/platforms/asap7/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_256x32.lib
include $(UCS_ROOT)/flow/asap7_common.mk

# Differences from the common settings, each with its reason:
# - the block's own constraints (tap, drive and APB ports); read again before clock tree
#   synthesis for the reset, as in the common flow;
export SDC_FILE = $(UCS_ROOT)/flow/trace/trace.sdc
export PRE_CTS_TCL = $(UCS_ROOT)/flow/trace/trace.sdc
# - the 24 macros (about 8,400 um2) dominate the area, so the die is set directly rather than
#   from a utilisation of the standard cells: two banks of twelve macros with their halos
#   (about 13,700 um2) and the logic at the common density fit with room for the channels;
export CORE_UTILIZATION =
export DIE_AREA = 0 0 200 200
export CORE_AREA = 2 2 198 198
export MACRO_PLACE_HALO = 2 2
# - adders stay on the common setting: the 32-bit counters and comparisons take the flow's
#   Kogge-Stone carry lookahead, not a ripple of full adders, which keeps them in one stage.

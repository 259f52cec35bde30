# Stock OpenROAD flow settings for ucs_fsgen on ASAP7 at its default parameters (four frame
# start outputs, sixteen monitored links). Paths follow this file, so a clean clone builds as
# it is.
UCS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

export PLATFORM = asap7
export DESIGN_NAME = ucs_fsgen
export DESIGN_NICKNAME = ucs_fsgen

export VERILOG_FILES = $(addprefix $(UCS_ROOT)/,$(filter %.v,$(file < $(UCS_ROOT)/rtl/fsgen.f)))
export VERILOG_INCLUDE_DIRS = $(UCS_ROOT)/rtl/include
include $(UCS_ROOT)/flow/asap7_common.mk

# Differences from the common settings, each with its reason:
# - the block's own constraints (link taps, frame start outputs and the APB port); read again
#   before clock tree synthesis for the reset, as in the common flow.
export SDC_FILE = $(UCS_ROOT)/flow/fsgen/fsgen.sdc
export PRE_CTS_TCL = $(UCS_ROOT)/flow/fsgen/fsgen.sdc
# Kept from the common settings on purpose: no adder map and no ABC inside Yosys's generic
# synthesis. The widest arithmetic is the 32-bit saturating counters and the 16/17-bit
# compares and adds of the skew pipeline, one per stage; without an adder map they take the
# flow's Kogge-Stone carry lookahead rather than a ripple of full-adder cells, and the flow's
# own ABC pass still maps the logic to the library.

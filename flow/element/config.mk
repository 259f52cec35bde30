# Stock OpenROAD flow settings for ucs_element on ASAP7, built as the front variant of the
# 16x16 fabric: the variant with the most logic (frame start delay line, route swap logic
# and the forward register). Paths follow this file, so a clean clone builds as it is.
UCS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

export PLATFORM = asap7
export DESIGN_NAME = ucs_element
export DESIGN_NICKNAME = ucs_element_front

# The sources are the element's file list; its include directory holds the shared constants.
export VERILOG_FILES = $(addprefix $(UCS_ROOT)/,$(filter %.v,$(file < $(UCS_ROOT)/rtl/element.f)))
export VERILOG_INCLUDE_DIRS = $(UCS_ROOT)/rtl/include
export VERILOG_TOP_PARAMS = FS_DELAY 5 NIBBLE_SEL 0 STRIP_ROUTE 0 ROUTE_SWAP_EN 1
export SDC_FILE = $(UCS_ROOT)/flow/ucs.sdc

# Synthesis: the slang front end reads the Verilog-2005 sources; Yosys's own mapping without
# ABC, and no adder map: the element has no adder wider than 2 bits.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Slow corner for optimisation, both corners for timing.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# A small standard-cell block (about 600 cells after synthesis): 40% utilisation leaves room
# for the hold buffers on the inputs and for routing.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# The reset constraints join once the design is placed (see the SDC); per-corner sign-off
# figures for flow/check_reports.py are written after the final report.
export PRE_CTS_TCL = $(UCS_ROOT)/flow/ucs.sdc
export POST_FINAL_REPORT_TCL = $(UCS_ROOT)/flow/ucs_report.tcl

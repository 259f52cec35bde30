# Settings shared by every block of this repository in the stock OpenROAD flow on ASAP7.
# Each block's config.mk sets UCS_ROOT, its design name and sources, then includes this file.

export SDC_FILE = $(UCS_ROOT)/flow/ucs.sdc

# Synthesis: the slang front end reads the Verilog-2005 sources; Yosys's own mapping without
# ABC, and no adder map: the elements have no adder wider than 2 bits.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Slow corner for optimisation, both corners for timing.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Small standard-cell blocks (about 600 cells after synthesis for the element, 4,400 for the
# fabric): 40% utilisation leaves room for the hold buffers on the inputs and for routing.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# The reset constraints join once the design is placed (see the SDC); per-corner sign-off
# figures for flow/check_reports.py are written after the final report.
export PRE_CTS_TCL = $(UCS_ROOT)/flow/ucs.sdc
export POST_FINAL_REPORT_TCL = $(UCS_ROOT)/flow/ucs_report.tcl

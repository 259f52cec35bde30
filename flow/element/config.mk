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
include $(UCS_ROOT)/flow/asap7_common.mk

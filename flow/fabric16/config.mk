# Stock OpenROAD flow settings for ucs_fabric16 on ASAP7: two boards of two front and two
# back elements each, flattened into one block. Paths follow this file, so a clean clone
# builds as it is.
UCS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

export PLATFORM = asap7
export DESIGN_NAME = ucs_fabric16
export DESIGN_NICKNAME = ucs_fabric16

# The sources are the element's file list and the fabric's own files; the fabric list names
# the element list, which the filter drops, so the element files are added here.
export VERILOG_FILES = $(addprefix $(UCS_ROOT)/,$(filter %.v,$(file < $(UCS_ROOT)/rtl/element.f) \
                       $(file < $(UCS_ROOT)/rtl/fabric.f)))
export VERILOG_INCLUDE_DIRS = $(UCS_ROOT)/rtl/include
include $(UCS_ROOT)/flow/asap7_common.mk

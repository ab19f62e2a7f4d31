export DESIGN_NAME = sar_ufd

include $(dir $(lastword $(MAKEFILE_LIST)))layout_common.mk

export VERILOG_FILES = $(call sar_sources,$(SAR_ROOT)/rtl/sar_ufd_syn.f)
export SDC_FILE = $(SAR_ROOT)/syn/sar_ufd.sdc

# The macros are a third of the cell area. A utilization of 40 percent leaves room for their halos
# and for the routing.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# The units stay modules with their own ports in every step, so that each unit of the routed
# netlist can be proven against its RTL.
export OPENROAD_HIERARCHICAL = 1
export PRE_FLOORPLAN_TCL = $(SAR_ROOT)/syn/keep_unit_outputs.tcl

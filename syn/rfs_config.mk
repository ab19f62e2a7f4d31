export DESIGN_NAME = sar_rfs

include $(dir $(lastword $(MAKEFILE_LIST)))layout_common.mk

export VERILOG_FILES = $(call sar_sources,$(SAR_ROOT)/rtl/sar_rfs_syn.f)
export SDC_FILE = $(SAR_ROOT)/syn/sar_rfs.sdc

# The program memory and the table are more than half of the cell area. A utilization of 35
# percent leaves room for the macro halos and for the routing of the 16 event ports.
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

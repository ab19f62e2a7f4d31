export DESIGN_NAME = sar_bpd

include $(dir $(lastword $(MAKEFILE_LIST)))layout_common.mk

export VERILOG_FILES = $(call sar_sources,$(SAR_ROOT)/rtl/sar_bpd_syn.f)
export SDC_FILE = $(SAR_ROOT)/syn/sar_bpd.sdc

# The check and variable stores are macros. A utilization of 40 percent leaves room for their
# halos and for the lane permutations, which cross the whole datapath.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

export PLATFORM = asap7

SAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# sources of a file list, nested -f lists expanded, paths from the repository root
sar_list_words = $(shell sed -e 's#//.*##' -e 's/#.*//' $(1))
sar_sources = $(call sar_expand,$(call sar_list_words,$(1)))
sar_expand = $(if $(1),$(if $(filter -f,$(firstword $(1))),$(call sar_sources,$(SAR_ROOT)/$(word 2,$(1))) $(call sar_expand,$(wordlist 3,$(words $(1)),$(1))),$(SAR_ROOT)/$(firstword $(1)) $(call sar_expand,$(wordlist 2,$(words $(1)),$(1)))))

# every macro that the RAM tiling can pick, so that a table of another size needs no change here
SAR_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(SAR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SAR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners, the slow one first as in synthesis; the macros have one library for both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# rst_n is timed from the resize step on, which builds its tree. From clock tree synthesis on, the
# constraints that each step writes hold its delays.
export PRE_RESIZE_TCL = $(SAR_ROOT)/syn/reset_timing.tcl
export PRE_DETAIL_PLACE_TCL = $(SAR_ROOT)/syn/reset_timing.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(SAR_ROOT)/syn/reset_timing.tcl
export PRE_CTS_TCL = $(SAR_ROOT)/syn/reset_timing.tcl

# figures of the routed design, taken after the final extraction
export POST_FINAL_REPORT_TCL = $(SAR_ROOT)/syn/layout_figures.tcl

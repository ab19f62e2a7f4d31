LAYPNR ?= laypnr
PNR_TIMEOUT ?= 43200
PNR_STAGE ?= finish
PNR_ROOT ?= build/pnr
PNR_CORES ?= $(NPROC)

# laypnr's own settings are made once, in the first step, and the design keeps them
PNR_SETTINGS := POST_SYNTH_TCL=$(abspath tools/layout_settings.tcl)

# The stock flow lays out the synthesized netlist with laypnr in place of openroad. Its own
# synthesis must not run: the netlist and constraints are put where that stage leaves its
# results, and -o tells make to take them as they are.
# $(call pnr_build,NAME,TOP,CONFIG,SDC,NETLIST,UNITS)
define pnr_build
	@test -f $(5) || { echo "[FAIL] pnr $(1): $(5) missing"; exit 1; }
	@rm -rf $(PNR_ROOT)/$(1)
	@mkdir -p $(PNR_ROOT)/$(1)/results/asap7/$(2)/base
	@cp -p $(5) $(PNR_ROOT)/$(1)/results/asap7/$(2)/base/1_2_yosys.v
	@cp -p $(4) $(PNR_ROOT)/$(1)/results/asap7/$(2)/base/1_2_yosys.sdc
$(call checked,pnr $(1) $(PNR_STAGE),$(PNR_ROOT)/$(1)/pnr.log,\
  start=$$(date +%s); \
  MAKEFLAGS= timeout $(PNR_TIMEOUT) make -f $(FLOW_HOME)/Makefile $(PNR_SETTINGS) \
    DESIGN_CONFIG=$(abspath $(3)) \
    WORK_HOME=$(abspath $(PNR_ROOT)/$(1)) \
    OPENROAD_EXE=$$(command -v $(LAYPNR)) \
    SYNTH_NETLIST_FILES=$(abspath $(5)) \
    NUM_CORES=$(PNR_CORES) \
    -o $(abspath $(PNR_ROOT)/$(1)/results/asap7/$(2)/base/1_2_yosys.v) \
    -o $(abspath $(PNR_ROOT)/$(1)/results/asap7/$(2)/base/1_2_yosys.sdc) \
    $(PNR_STAGE) && \
  echo "$$(( $$(date +%s) - start ))" > $(PNR_ROOT)/$(1)/wall_seconds)
$(if $(filter finish,$(PNR_STAGE)),$(call checked,pnr summary $(1),$(PNR_ROOT)/$(1)/summary.txt,\
  $(PYTHON) tools/layout_summary.py $(PNR_ROOT)/$(1) --top $(2) --source $(5) --units '$(6)'))
	$(if $(filter finish,$(PNR_STAGE)),@cat $(PNR_ROOT)/$(1)/summary.txt)
endef

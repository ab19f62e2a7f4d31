POPPY ?= poppy
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
# the simulator's build of a C++ harness takes Verilator's options
SIM_VERILATE = $(POPPY) verilate
SLANG ?= slang
GATESYN ?= gatesyn
PYTHON ?= python3
NPROC := $(shell nproc)

FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM

SIM_TIMEOUT ?= 900
SYNTH_TIMEOUT ?= 3600
SYNTH_ROOT ?= build/synth

# slow corner and regular threshold, with the macros last because the first library sets the units
SYNTH_LIBS := \
  $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(sort $(wildcard $(LIB_DIR)/fakeram7_*.lib))
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
MACRO_CELLS := fakeram7_*

# the macros' simulation models declare their ports for the structural checks
MACRO_MODELS := $(sort $(wildcard rtl/ram/sim/fakeram7_*.sv))
ELAB_MACROS := \
  --ours rtl/ram/sim/sar_ram_model.sv \
  $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt
# unique case keeps a default so that values outside the listed items stay defined in synthesis
SLANG_LINT := $(SLANG) -Wextra -Wpedantic -Werror -Wno-case-redundant-default --quiet
VERILATE_OPTIONS := --cc --exe --build -j $(NPROC) --assert -Wno-fatal

# $(call checked,LABEL,LOG,COMMAND): runs COMMAND into LOG and prints one result line
define checked
	@mkdir -p $(dir $(2))
	@if ( $(3) ) > $(2) 2>&1; then \
	  echo "[pass] $(1)"; \
	else \
	  tail -n 30 $(2); echo "[FAIL] $(1), log in $(2)"; exit 1; \
	fi
endef

# $(call sim_checked,LABEL,LOG,COMMAND): as checked, and an ERROR line in the log fails too
define sim_checked
	@mkdir -p $(dir $(2))
	@if ( $(3) ) > $(2) 2>&1 && ! grep -q '^ERROR' $(2); then \
	  echo "[pass] $(1)"; \
	else \
	  tail -n 30 $(2); echo "[FAIL] $(1), log in $(2)"; exit 1; \
	fi
endef

# $(call sim_bench,FILELIST,TOP,DIR,SEED[,PLUSARGS])
define sim_bench
$(call sim_checked,sim $(2) seed $(4),$(3)/sim.log,\
  timeout $(SIM_TIMEOUT) $(POPPY) sim -f $(1) --top $(2) --seed $(4) $(5))
endef

# $(call sim_harness_build,FILELIST,TOP,HARNESS,DIR): builds DIR/sim from a C++ harness
define sim_harness_build
$(call checked,poppy verilate $(2),$(4)/build.log,\
  $(POPPY) verilate $(VERILATE_OPTIONS) -f $(1) --top-module $(2) $(abspath $(3)) --Mdir $(4) -o sim)
endef

# $(call verilator_build,FILELIST,TOP,HARNESS,DIR)
define verilator_build
$(call checked,verilator $(2),$(4)/build.log,\
  $(VERILATOR) $(VERILATE_OPTIONS) -f $(1) --top-module $(2) $(abspath $(3)) --Mdir $(4) -o sim)
endef

# Verilator 5.052 has no --coverage-branch. Its line coverage counts each arm of if and case, and
# the info file lists these as branches.
# $(call verilator_coverage_build,FILELIST,TOP,HARNESS,DIR)
define verilator_coverage_build
$(call checked,verilator coverage $(2),$(4)/build.log,\
  $(VERILATOR) $(VERILATE_OPTIONS) --coverage-line -f $(1) --top-module $(2) $(abspath $(3)) --Mdir $(4) -o sim)
endef

# $(call harness_run,LABEL,DIR,ARGUMENTS)
define harness_run
$(call sim_checked,$(1),$(2)/run.log,cd $(2) && timeout $(SIM_TIMEOUT) ./sim $(3))
endef

COVERAGE_COUNT := awk -F '[:,]' '/^DA:/ { n++; if ($$3 > 0) h++ } /^BRDA:/ { b++; if ($$5 > 0) c++ } END { if (!n) exit 1; printf "lines %d of %d, branches %d of %d\n", h, n, c, b }'

# $(call coverage_info,DIR,DATAFILES): writes DIR/coverage.info and prints line and branch counts
define coverage_info
$(call checked,coverage summary,$(1)/coverage.log,\
  $(VERILATOR_COVERAGE) --write-info $(1)/coverage.info $(2) && $(COVERAGE_COUNT) $(1)/coverage.info)
	@cat $(1)/coverage.log
endef

# $(call lint_build,NAME,FILELIST,TOP,PARAMETERS)
define lint_build
$(call checked,lint verilator $(1),build/lint/$(1)/verilator.log,\
  $(VERILATOR_LINT) -f $(2) --top-module $(3) $(addprefix -G,$(4)))
$(call checked,lint slang $(1),build/lint/$(1)/slang.log,\
  $(SLANG_LINT) -f $(2) --top $(3) $(addprefix -G ,$(4)))
endef

# $(call elab_build,NAME,FILELIST,TOP,PARAMETERS)
define elab_build
$(call checked,elab $(1),build/elab/$(1)/elab.log,\
  $(GATESYN) lint --top $(3) --rules chip --no-latches $(ELAB_MACROS) \
    $(addprefix -G ,$(4)) -f $(2))
endef

SYNTH_ENV = SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' TMPDIR=/tmp
SYNTH_SCRIPT = timeout $(SYNTH_TIMEOUT) $(GATESYN) tools/synth.tcl

# The flat run gives the timing of the whole design. A second run keeps the units in place with
# the ports of their text and writes units/TOP.v, the netlist of the release, which is laid out
# and proved unit by unit.
# NAME.groups names pin patterns whose worst endpoint each run reports in groups.rpt.
# $(call synth_build,NAME,FILELIST,TOP,PARAMETERS,SDC,UNITS)
define synth_build
	@rm -rf $(SYNTH_ROOT)/$(1)
$(call checked,synth $(1),$(SYNTH_ROOT)/$(1)/synth.log,\
  start=$$(date +%s); \
  $(SYNTH_ENV) SYNTH_GROUPS='$($(1).groups)' \
  $(SYNTH_SCRIPT) $(3) $(2) $(SYNTH_ROOT)/$(1) $(5) $(NPROC) $(4) && \
  echo "$$(( $$(date +%s) - start ))" > $(SYNTH_ROOT)/$(1)/wall_seconds)
$(if $(6),$(call checked,synth units $(1),$(SYNTH_ROOT)/$(1)/units/synth.log,\
  start=$$(date +%s); \
  $(SYNTH_ENV) SYNTH_UNITS='$(6)' SYNTH_GROUPS='$($(1).groups)' \
  $(SYNTH_SCRIPT) $(3) $(2) $(SYNTH_ROOT)/$(1)/units $(5) $(NPROC) $(4) && \
  echo "$$(( $$(date +%s) - start ))" > $(SYNTH_ROOT)/$(1)/units/wall_seconds))
$(call checked,synth report $(1),$(SYNTH_ROOT)/$(1)/summary.txt,\
  $(PYTHON) tools/synth_report.py $(SYNTH_ROOT)/$(1) --top $(3) --macros '$(MACRO_CELLS)' \
    $(if $(6),--units '$(6)'))
	@cat $(SYNTH_ROOT)/$(1)/summary.txt
$(if $($(1).groups),$(call checked,synth groups $(1),$(SYNTH_ROOT)/$(1)/groups.txt,\
  for run in $(SYNTH_ROOT)/$(1) $(if $(6),$(SYNTH_ROOT)/$(1)/units); do \
    echo "$$run"; grep '^Endpoint' $$run/groups.rpt; \
    test "$$(grep -c '^Endpoint' $$run/groups.rpt)" -eq $(words $($(1).groups)) || exit 1; \
  done)
	@cat $(SYNTH_ROOT)/$(1)/groups.txt)
endef

include tools/layout.mk

# every tool the checks call must be on PATH
CHECK_TOOLS := $(POPPY) $(VERILATOR) $(VERILATOR_COVERAGE) $(SLANG) $(GATESYN) $(PYTHON)
.PHONY: check-tools
check-tools:
	@missing=""; for tool in $(CHECK_TOOLS); do command -v $$tool >/dev/null 2>&1 || missing="$$missing $$tool"; done; \
	if [ -n "$$missing" ]; then echo "[FAIL] tools not on PATH:$$missing"; exit 1; fi; echo "[pass] tools on PATH"

GATE_ROOT ?= build/gate
CELL_MODEL_DIR := $(PLATFORM_DIR)/verilog/stdcell
CELL_MODELS := $(sort $(wildcard $(CELL_MODEL_DIR)/*RVT*.v)) $(CELL_MODEL_DIR)/empty.v

include tools/equiv.mk

include tools/gate.mk

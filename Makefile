include tools/flow.mk

.DEFAULT_GOAL := all

# shipped builds: top, file list stem (rtl/STEM.f, rtl/STEM_syn.f) and parameters
BUILDS ?= ram_flop ram_macro
ram_flop.top := sar_ram_flat
ram_flop.list := rtl/ram_flat
ram_flop.params := WIDTH=12 DEPTH=200
ram_macro.top := sar_ram_flat
ram_macro.list := rtl/ram_flat
ram_macro.params := WIDTH=32 DEPTH=547

build_top = $(or $($(1).top),$(1))
build_list = $(or $($(1).list),rtl/$(1))
build_sdc = $(or $($(1).sdc),syn/$(call build_top,$(1)).sdc)

UNIT_BENCHES := $(sort $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f)))
TOP_TESTS ?=

.PHONY: all lint test elab synth coverage formal mutants pnr model no-unit-benches

all: lint test elab

lint: $(addprefix lint-,$(BUILDS))
lint-%:
	$(call lint_build,$*,$(call build_list,$*).f,$(call build_top,$*),$($*.params))

test: $(if $(UNIT_BENCHES),$(addprefix unit-,$(UNIT_BENCHES)),no-unit-benches) $(TOP_TESTS)
unit-%:
	$(call sim_bench,dv/unit/$*/tb.f,tb_$*,build/unit/$*,1)
no-unit-benches:
	@echo "[FAIL] test: no testbench found as dv/unit/*/tb.f"; exit 1

elab: $(addprefix elab-,$(BUILDS))
elab-%:
	$(call elab_build,$*,$(call build_list,$*)_syn.f,$(call build_top,$*),$($*.params))

synth: $(addprefix synth-,$(BUILDS))
synth-%:
	$(call synth_build,$*,$(call build_list,$*)_syn.f,$(call build_top,$*),$($*.params),$(call build_sdc,$*))

coverage formal mutants pnr model:
	@echo "[FAIL] $@: this check is not built yet"; exit 1

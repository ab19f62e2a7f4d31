include tools/flow.mk
include dv/model/model.mk
include dv/harness/harness.mk
include dv/mutants/mutants.mk
include formal/formal.mk
include dv/rfs/model/rfs_model.mk
include dv/rfs/harness/rfs.mk
include dv/rfs/system/rfs_system.mk
include dv/bpd/model/bpd_model.mk
include dv/bpd/harness/bpd.mk
include dv/bpd/system/bpd_system.mk

.DEFAULT_GOAL := all

# shipped builds: top, file list stem (rtl/STEM.f, rtl/STEM_syn.f), parameters and the units
# that synthesis keeps in place for the layout and the proofs
BUILDS ?= sar_ufd sar_rfs sar_bpd_x sar_bpd_z
sar_ufd.units := sar_ingest sar_seq sar_graph sar_grow sar_uf sar_peel sar_commit sar_csr
# register groups of the root table whose worst endpoint synthesis reports
sar_ufd.groups := *u_uf*u_buffer.*_q*/D *u_uf*u_commit.*/D *u_uf*rsp_q*/D *u_uf*u_slot.*/D \
  *u_uf*u_bank.*/D *u_uf*/D

# the belief-propagation decoder is built for each check type
sar_bpd_x.top := sar_bpd
sar_bpd_x.list := rtl/sar_bpd
sar_bpd_x.params := CheckType=0
sar_bpd_x.sdc := syn/sar_bpd.sdc
sar_bpd_z.top := sar_bpd
sar_bpd_z.list := rtl/sar_bpd
sar_bpd_z.params := CheckType=1
sar_bpd_z.sdc := syn/sar_bpd.sdc

build_top = $(or $($(1).top),$(1))
build_list = $(or $($(1).list),rtl/$(1))
build_sdc = $(or $($(1).sdc),syn/$(call build_top,$(1)).sdc)

UNIT_BENCHES := $(sort $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f)))
TOP_TESTS ?= model-check top-test rfs-model-check rfs-top-test rfs-system-test \
  bpd-model-check bpd-top-test bpd-system-test

.PHONY: all ci lint test elab synth coverage model-check no-unit-benches

all: lint test elab

# CI runs every check in one make, the longest first. The proofs take one core each and start
# before the rest, so that their time-outs hold on a loaded machine. Each list and build then
# takes a quarter of the cores, and the mutants of a block run as many rows side by side, so
# that the checks that run together fill the cores without crowding them.
CI_JOBS := $(shell echo $$(( ($(NPROC) + 3) / 4 )))
CI_GOALS := check-tools $(FORMAL_BY_TIME) top-coverage bpd-coverage mutants-bpd top-test \
  mutants-rfs rfs-coverage formal formal-rfs formal-bpd test mutants-ufd lint elab
CI_SETTINGS := HARNESS_JOBS=$(CI_JOBS) RFS_JOBS=$(CI_JOBS) BPD_JOBS=$(CI_JOBS) \
  RFS_SYSTEM_JOBS=$(CI_JOBS) BPD_SYSTEM_JOBS=$(CI_JOBS) MUTANT_JOBS=$(CI_JOBS) \
  RFS_MUTANT_RUNS=$(CI_JOBS) RFS_MUTANT_JOBS=$(CI_JOBS) \
  BPD_MUTANT_RUNS=$(CI_JOBS) BPD_MUTANT_JOBS=$(CI_JOBS)

# every mutant's copy compiles the same harness, so a compiler cache builds it once
CI_CACHE := $(if $(shell command -v ccache),\
  OBJCACHE=ccache CCACHE_DIR=$(CURDIR)/build/ccache CCACHE_BASEDIR=$(CURDIR))

ci:
	@$(MAKE) --no-print-directory -k -j $(NPROC) --output-sync=target $(CI_SETTINGS) $(CI_CACHE) \
	  $(CI_GOALS)

lint: $(addprefix lint-,$(BUILDS)) lint-headers
lint-%:
	$(call lint_build,$*,$(call build_list,$*).f,$(call build_top,$*),$($*.params))

# the register headers compile as C and as C++ without a warning
REG_HEADERS := $(sort $(wildcard sw/*.h))
.PHONY: lint-headers
lint-headers:
	$(call checked,register headers,build/lint/headers.log,\
	  test -n "$(REG_HEADERS)" && for header in $(REG_HEADERS); do \
	    $(CC) -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c $$header && \
	    $(CXX) -std=c++17 -Wall -Wextra -Werror -fsyntax-only -x c++ $$header || exit 1; done)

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
	$(call synth_build,$*,$(call build_list,$*)_syn.f,$(call build_top,$*),$($*.params),$(call build_sdc,$*),$($*.units))

# layout of the top for a release, outside CI, from the netlist that keeps the units
pnr: synth-sar_ufd
	$(call pnr_build,sar_ufd,sar_ufd,syn/config.mk,$(call build_sdc,sar_ufd),$(SYNTH_ROOT)/sar_ufd/units/sar_ufd.v,$(sar_ufd.units))

# layout of the sequencer from its flat netlist, outside CI
.PHONY: pnr-sar_rfs
pnr-sar_rfs: synth-sar_rfs
	$(call pnr_build,sar_rfs,sar_rfs,syn/rfs_config.mk,$(call build_sdc,sar_rfs),$(SYNTH_ROOT)/sar_rfs/sar_rfs.v,)

# release checks of the netlists, outside CI
.PHONY: equiv gate-sim gate-test
equiv:
	$(call equiv_build,sar_ufd,$(call build_list,sar_ufd)_syn.f,sar_ufd,$(sar_ufd.params),$(call build_sdc,sar_ufd),rst_n=0,$(sar_ufd.units),$(SYNTH_ROOT)/sar_ufd/units/sar_ufd.v,$(PNR_ROOT)/sar_ufd/results/asap7/sar_ufd/base/6_final.v)

# the sequencer's netlists are proved flat, since they keep no units
.PHONY: equiv-sar_rfs
equiv-sar_rfs:
	$(call equiv_build,sar_rfs,$(call build_list,sar_rfs)_syn.f,sar_rfs,,$(call build_sdc,sar_rfs),rst_n=0,,$(SYNTH_ROOT)/sar_rfs/sar_rfs.v,$(PNR_ROOT)/sar_rfs/results/asap7/sar_rfs/base/6_final.v)

gate-sim:
	$(call gate_sim,dv/gate/tb.f,tb_gate,$(SYNTH_ROOT)/sar_ufd/units/sar_ufd.v,$(GATE_ROOT)/sar_ufd/sim,1)

gate-test:
	$(call gate_test,dv/gate/harness.f,sar_ufd,$(SYNTH_ROOT)/sar_ufd/units/sar_ufd.v,$(GATE_ROOT)/sar_ufd/harness,$(HARNESS_CXX),$(HARNESS_CFLAGS),dv/tests/cases/gate.list)

# the sequencer's gate-level checks take the synthesized netlist, or the routed one with
# RFS_GATE_NETLIST=routed
RFS_GATE_NETLIST ?= synth
rfs_gate_netlist.synth := $(SYNTH_ROOT)/sar_rfs/sar_rfs.v
rfs_gate_netlist.routed := $(PNR_ROOT)/sar_rfs/results/asap7/sar_rfs/base/6_final.v
rfs_gate_dir.synth := $(GATE_ROOT)/sar_rfs
rfs_gate_dir.routed := $(GATE_ROOT)/sar_rfs/routed
RFS_GATE_NETLIST_FILE = $(or $(rfs_gate_netlist.$(RFS_GATE_NETLIST)),\
  $(error RFS_GATE_NETLIST is synth or routed, not $(RFS_GATE_NETLIST)))
RFS_GATE_DIR = $(rfs_gate_dir.$(RFS_GATE_NETLIST))

.PHONY: gate-sim-sar_rfs gate-test-sar_rfs
gate-sim-sar_rfs:
	$(call gate_sim,dv/gate/rfs/tb.f,tb_rfs_gate,$(RFS_GATE_NETLIST_FILE),$(RFS_GATE_DIR)/sim,1)

gate-test-sar_rfs:
	$(call gate_test,dv/gate/rfs/harness.f,sar_rfs,$(RFS_GATE_NETLIST_FILE),$(RFS_GATE_DIR)/harness,$(RFS_HARNESS_CXX),$(RFS_CFLAGS),dv/tests/cases/rfs_gate.list)

# layout of the belief-propagation decoder, one per check type, from its flat netlist, outside CI
.PHONY: pnr-sar_bpd_x pnr-sar_bpd_z
pnr-sar_bpd_x pnr-sar_bpd_z: pnr-sar_bpd_%: synth-sar_bpd_%
	$(call pnr_build,sar_bpd_$*,sar_bpd,syn/bpd_config.mk,$(call build_sdc,sar_bpd_$*),$(SYNTH_ROOT)/sar_bpd_$*/sar_bpd.v,)

# the decoder's netlists are proved flat for each check type, with every register that the RTL
# marks dont_touch compared as an output
.PHONY: equiv-sar_bpd_x equiv-sar_bpd_z
equiv-sar_bpd_x equiv-sar_bpd_z: equiv-sar_bpd_%:
	$(call equiv_build,sar_bpd_$*,$(call build_list,sar_bpd_$*)_syn.f,sar_bpd,$(sar_bpd_$*.params),$(call build_sdc,sar_bpd_$*),rst_n=0,,$(SYNTH_ROOT)/sar_bpd_$*/sar_bpd.v,$(PNR_ROOT)/sar_bpd_$*/results/asap7/sar_bpd/base/6_final.v,kept)

# the decoder's gate-level checks take the synthesized netlist of each check type, or the routed
# one with BPD_GATE_NETLIST=routed
BPD_GATE_NETLIST ?= synth
bpd_gate_netlist.synth = $(SYNTH_ROOT)/sar_bpd_$(1)/sar_bpd.v
bpd_gate_netlist.routed = $(PNR_ROOT)/sar_bpd_$(1)/results/asap7/sar_bpd/base/6_final.v
bpd_check_type.x := 0
bpd_check_type.z := 1
BPD_GATE_NETLIST_FILE = $(if $(bpd_gate_netlist.$(BPD_GATE_NETLIST)),$(call bpd_gate_netlist.$(BPD_GATE_NETLIST),$(1)),\
  $(error BPD_GATE_NETLIST is synth or routed, not $(BPD_GATE_NETLIST)))
BPD_GATE_DIR = $(GATE_ROOT)/sar_bpd_$(1)/$(BPD_GATE_NETLIST)

.PHONY: gate-sim-sar_bpd_x gate-sim-sar_bpd_z gate-test-sar_bpd_x gate-test-sar_bpd_z
gate-sim-sar_bpd_x gate-sim-sar_bpd_z: gate-sim-sar_bpd_%:
	$(call gate_sim,dv/gate/bpd/tb_$*.f,tb_bpd_gate,$(call BPD_GATE_NETLIST_FILE,$*),$(call BPD_GATE_DIR,$*)/sim,1)

gate-test-sar_bpd_x gate-test-sar_bpd_z: gate-test-sar_bpd_%:
	$(call gate_test,dv/gate/bpd/harness.f,sar_bpd,$(call BPD_GATE_NETLIST_FILE,$*),$(call BPD_GATE_DIR,$*)/harness,$(BPD_HARNESS_CXX),$(BPD_CFLAGS) -DBPD_CHECK_TYPE=$(bpd_check_type.$*),dv/tests/cases/bpd_gate.list)

coverage: top-coverage rfs-coverage bpd-coverage

model-check:
	$(call checked,model self-test,$(MODEL_DIR)/test.log,$(MAKE) --no-print-directory model-test)

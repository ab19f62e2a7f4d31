SBY ?= sby
FORMAL_BUILD := build/formal

# Proofs as file:task:time-out. The time-out is three times the wall time of the task measured
# on two cores, rounded up to whole minutes. A bmc task passes as bounded to its depth, a prove
# task as proved.
FORMAL_PROOFS := \
  formal/uf/sar_uf.sby:control:300 \
  formal/uf/sar_uf.sby:progress:180 \
  formal/uf/sar_uf.sby:partition_root:540 \
  formal/uf/sar_uf.sby:partition_merge:540 \
  formal/uf/sar_uf.sby:lifecycle_root:540 \
  formal/uf/sar_uf.sby:lifecycle_merge:540 \
  formal/uf/sar_uf.sby:cover:120 \
  formal/uf/sar_uf.sby:cover_stale:180 \
  formal/uf/sar_uf.sby:cover_peel:420 \
  formal/uf/sar_uf.sby:cover_abort:360 \
  formal/seq/sar_seq.sby:prove:240 \
  formal/seq/sar_seq.sby:cover:60

include formal/rfs/rfs_formal.mk
include formal/bpd/bpd_formal.mk

formal_file = $(word 1,$(subst :, ,$(1)))
formal_task = $(word 2,$(subst :, ,$(1)))
formal_timeout = $(word 3,$(subst :, ,$(1)))
formal_name = $(basename $(notdir $(call formal_file,$(1))))_$(call formal_task,$(1))
formal_option = $(shell sed -n 's/^$(call formal_task,$(1)): *$(2) *//p' $(call formal_file,$(1)))
formal_mode = $(call formal_option,$(1),mode)
formal_result = $(strip \
  $(if $(filter bmc,$(call formal_mode,$(1))),bounded to depth $(call formal_option,$(1),depth)) \
  $(if $(filter prove,$(call formal_mode,$(1))),proved) \
  $(if $(filter cover,$(call formal_mode,$(1))),covered))

FORMAL_TARGETS := $(foreach proof,$(FORMAL_PROOFS),formal-$(call formal_name,$(proof)))
FORMAL_TARGETS_RFS := $(foreach proof,$(FORMAL_PROOFS_RFS),formal-$(call formal_name,$(proof)))
FORMAL_TARGETS_BPD := $(foreach proof,$(FORMAL_PROOFS_BPD),formal-$(call formal_name,$(proof)))

.PHONY: formal formal-sva formal-rfs formal-sva-rfs formal-bpd formal-sva-bpd $(FORMAL_TARGETS) \
  $(FORMAL_TARGETS_RFS) $(FORMAL_TARGETS_BPD)

formal: $(FORMAL_TARGETS) formal-sva
formal-rfs: $(FORMAL_TARGETS_RFS) formal-sva-rfs
formal-bpd: $(FORMAL_TARGETS_BPD) formal-sva-bpd

# SymbiYosys exits 0 only on PASS, so a failed, undecided, timed-out or crashed run fails here
define formal_rule
formal-$(call formal_name,$(1)):
	$$(call checked,formal $(call formal_name,$(1)) $(call formal_result,$(1)),\
	  $(FORMAL_BUILD)/$(call formal_name,$(1)).log,\
	  timeout $(call formal_timeout,$(1)) $(SBY) -f -d $(abspath $(FORMAL_BUILD)/$(call formal_name,$(1))) \
	    $(call formal_file,$(1)) $(call formal_task,$(1)) && \
	  grep -q '^PASS' $(FORMAL_BUILD)/$(call formal_name,$(1))/status)
	@echo "  $(call formal_name,$(1)): $$$$(cut -d ' ' -f 3 $(FORMAL_BUILD)/$(call formal_name,$(1))/status) s"
endef

FORMAL_ALL := $(FORMAL_PROOFS) $(FORMAL_PROOFS_RFS) $(FORMAL_PROOFS_BPD)
$(foreach proof,$(FORMAL_ALL),$(eval $(call formal_rule,$(proof))))

# every proof target, the longest time-out first
FORMAL_BY_TIME := $(shell printf '%s\n' $(foreach proof,$(FORMAL_ALL),\
  $(call formal_timeout,$(proof)):formal-$(call formal_name,$(proof))) | sort -t: -k1,1nr -s | cut -d: -f2)

# the checker of the root-table proof properties on the unit testbench
formal-sva:
	$(call sim_bench,formal/uf/sim.f,tb_uf,$(FORMAL_BUILD)/sva_uf,1)

# the sequencer's proof properties as concurrent assertions on its top-level list
formal-sva-rfs:
	@$(MAKE) --no-print-directory rfs-top-test RFS_LABEL='formal sva rfs' \
	  RFS_SIM_BUILD=$(FORMAL_BUILD)/sva_rfs \
	  RFS_FILELISTS='-f rtl/sar_rfs.f -f rtl/sar_rfs_chk.f -f formal/rfs/props.f'

# the decoder's proof properties as concurrent assertions on its top-level list
formal-sva-bpd:
	@$(MAKE) --no-print-directory bpd-top-test BPD_SIM_BUILD=$(FORMAL_BUILD)/sva_bpd \
	  BPD_FILELISTS='-f rtl/sar_bpd.f -f rtl/sar_bpd_chk.f -f formal/bpd/props.f'

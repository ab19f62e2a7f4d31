# units whose rows run in the mutants check, for each block
MUTANT_UNITS := sar_ingest sar_seq sar_csr sar_graph sar_grow sar_uf sar_peel sar_commit
RFS_MUTANT_UNITS := sar_rfs_disc sar_rfs_result sar_rfs_round sar_rfs_frame sar_rfs_core \
  sar_rfs_event sar_rfs_csr
BPD_MUTANT_UNITS := sar_bpd_ingest sar_bpd_seq sar_bpd_check sar_bpd_var sar_bpd_commit \
  sar_bpd_csr
MUTANT_JOBS ?= $(NPROC)
MUTANT_LIMIT ?= 600

.PHONY: mutants mutants-ufd mutants-rfs mutants-bpd mutants-draw mutants-draw-rfs mutants-draw-bpd
mutants: mutants-ufd mutants-rfs mutants-bpd
mutants-ufd:
	@$(PYTHON) dv/mutants/run.py --units '$(MUTANT_UNITS)' --jobs $(MUTANT_JOBS) --limit $(MUTANT_LIMIT)
mutants-rfs:
	@$(PYTHON) dv/mutants/run.py --block sar_rfs --units '$(RFS_MUTANT_UNITS)' \
	  --jobs $(RFS_MUTANT_RUNS) --limit $(MUTANT_LIMIT)

# the sequencer's rows run its top-level list, built once for each mutant with few jobs, so that
# several mutants share the cores
RFS_MUTANT_RUNS ?= $(shell echo $$(( ($(NPROC) + 1) / 2 )))
RFS_MUTANT_JOBS ?= 2
.PHONY: rfs-mutant-test
rfs-mutant-test:
	@$(MAKE) --no-print-directory rfs-top-test RFS_LABEL='rfs mutant' RFS_SIM_BUILD=build/rfs_mutant \
	  RFS_JOBS=$(RFS_MUTANT_JOBS) RFS_ARGS=--stop

# the decoder's rows run its top-level list on the X-type build, several mutants side by side
BPD_MUTANT_RUNS ?= $(shell echo $$(( ($(NPROC) + 1) / 2 )))
BPD_MUTANT_JOBS ?= 2
mutants-bpd:
	@$(PYTHON) dv/mutants/run.py --block sar_bpd --units '$(BPD_MUTANT_UNITS)' \
	  --jobs $(BPD_MUTANT_RUNS) --limit $(MUTANT_LIMIT)
.PHONY: bpd-mutant-test
bpd-mutant-test:
	@$(MAKE) --no-print-directory bpd-top-test-0 BPD_SIM_BUILD=build/bpd_mutant \
	  BPD_JOBS=$(BPD_MUTANT_JOBS) BPD_ARGS=--stop

mutants-draw:
	@$(PYTHON) dv/mutants/draw.py
mutants-draw-rfs:
	@$(PYTHON) dv/mutants/draw.py --block sar_rfs
mutants-draw-bpd:
	@$(PYTHON) dv/mutants/draw.py --block sar_bpd

# proofs that survivors are equal to the product from reset; several minutes each, outside CI
MUTANT_PROOFS := m05 m09 m29 m39
.PHONY: mutants-proofs
mutants-proofs: $(addprefix mutants-proof-,$(MUTANT_PROOFS))
mutants-proof-%:
	$(call checked,mutant $* equal from reset,build/eqy/$*.log,\
	  cd dv/mutants/eqy && timeout 1800 $(SBY) -f -d ../../../build/eqy/$* $*.sby)

# the sequencer's survivors proved equal to the product
RFS_MUTANT_PROOFS := r02 r03 r18
.PHONY: mutants-proofs-rfs
mutants-proofs-rfs: $(addprefix mutants-proof-,$(RFS_MUTANT_PROOFS))

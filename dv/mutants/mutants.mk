# units whose rows run in the mutants check
MUTANT_UNITS := sar_ingest sar_seq sar_csr sar_graph sar_grow sar_uf sar_peel sar_commit
MUTANT_JOBS ?= $(NPROC)
MUTANT_LIMIT ?= 600

.PHONY: mutants mutants-draw
mutants:
	@$(PYTHON) dv/mutants/run.py --units '$(MUTANT_UNITS)' --jobs $(MUTANT_JOBS) --limit $(MUTANT_LIMIT)

mutants-draw:
	@$(PYTHON) dv/mutants/draw.py

# proofs that survivors are equal to the product from reset; several minutes each, outside CI
MUTANT_PROOFS := m05 m09 m29 m39
.PHONY: mutants-proofs
mutants-proofs: $(addprefix mutants-proof-,$(MUTANT_PROOFS))
mutants-proof-%:
	$(call checked,mutant $* equal from reset,build/eqy/$*.log,\
	  cd dv/mutants/eqy && timeout 1800 $(SBY) -f -d ../../../build/eqy/$* $*.sby)

EQCHECK ?= eqcheck
EQUIV_ROOT ?= build/equiv
EQUIV_BUDGET ?= 1800
EQUIV_DIRECT_BUDGET ?= 600
# The netlist-to-netlist step of a guided proof searches for the relation between registers that
# the two syntheses chose otherwise. eqcheck gives that search a share of the budget, which ran out
# at about 480 s for sar_grow on a loaded machine, so this step gets a larger budget and share.
EQUIV_GUIDE_BUDGET ?= 3000
EQUIV_GUIDE_SEARCH ?= 2400
EQUIV_THREADS ?= 4
EQUIV_NETLISTS ?= synth routed
EQUIV_LIBS := $(filter $(LIB_DIR)/fakeram7_%,$(SYNTH_LIBS))

# $(call equiv_references,NAME,FILELIST,TOP,PARAMETERS,UNITS): each unit alone, then the top with
# the units as black boxes
define equiv_references
$(call checked,equiv references $(1),$(EQUIV_ROOT)/$(1)/references.log,\
  mkdir -p $(EQUIV_ROOT)/$(1)/in/ref && \
  $(foreach unit,$(5),\
    $(GATESYN) ref --top $(unit) $(addprefix --lib ,$(EQUIV_LIBS)) -o $(EQUIV_ROOT)/$(1)/in/ref/$(unit).v \
      --findings $(EQUIV_ROOT)/$(1)/in/ref/$(unit).v.findings -f $(2) && ) \
  $(GATESYN) ref --top $(3) $(addprefix --lib ,$(EQUIV_LIBS)) $(addprefix --blackbox ,$(5)) \
    $(addprefix -G ,$(4)) -o $(EQUIV_ROOT)/$(1)/in/ref/$(3).v --findings $(EQUIV_ROOT)/$(1)/in/ref/$(3).v.findings -f $(2))
endef

# The netlist of a unit built in place has no stages of its own, since those of synthesis cover
# the whole design. Each unit is therefore synthesized once more alone, and its stages guide the
# proof. eqcheck believes nothing in them, so they need not match the netlist.
# These runs take the clock alone: the port delays of the top, where they name ports of a unit,
# led to other enables on a few registers, and with them the proof of sar_ingest found no answer.
# $(call equiv_guides,NAME,FILELIST,SDC,UNITS)
define equiv_guides
$(call checked,equiv guides $(1),$(EQUIV_ROOT)/$(1)/guides.log,\
  mkdir -p $(EQUIV_ROOT)/$(1)/in/guide && \
  tclsh tools/clock_sdc.tcl $(3) > $(EQUIV_ROOT)/$(1)/in/guide/clock.sdc && \
  $(foreach unit,$(4),\
    $(SYNTH_ENV) SYNTH_STAGES=$(EQUIV_ROOT)/$(1)/in/guide/$(unit)/stages \
    $(SYNTH_SCRIPT) $(unit) $(2) $(EQUIV_ROOT)/$(1)/in/guide/$(unit) \
      $(EQUIV_ROOT)/$(1)/in/guide/clock.sdc $(EQUIV_THREADS) && ) true)
endef

# $(call equiv_job,JOB,MODULE,REFERENCE,NETLIST,SDC,RESET,OPTIONS[,BUDGET][,SEARCH]): a shell
# command that writes and runs one job in the current folder
define equiv_job
if $(PYTHON) $(abspath tools/eqcheck_job.py) --reference $(3) --netlist $(4) --top $(2) \
     --sdc $(abspath $(5)) --reset $(6) --libs '$(SYNTH_LIBS)' --budget $(or $(8),$(EQUIV_BUDGET)) \
     --threads $(EQUIV_THREADS) --name $(1) $(7) > $(1).job 2> $(1).out; then \
  $(if $(9),EQCHECK_SEARCH_S=$(9)) timeout $$(( $(or $(8),$(EQUIV_BUDGET)) + 300 )) \
    $(EQCHECK) --config $(1).job >> $(1).out 2>&1; \
else \
  false; \
fi
endef

# A unit whose proof finds no answer within EQUIV_DIRECT_BUDGET is proved in two steps: the RTL
# against the netlist of its guide, whose own stages lead there, and that netlist against the
# unit. Registers whose enables or unused values the two runs chose otherwise leave the direct
# proof without a relation.
# eqcheck refuses inputs in its working folder and paths through a symbolic link, so each job runs
# in the real folder with its inputs in in/.
# $(call equiv_proof,NAME,LABEL,MODULE,SDC,RESET[,GUIDE][,REFERENCE]): a shell command that
# proves one module
define equiv_proof
( cd $$(realpath $(EQUIV_ROOT)/$(1)) && start=$$(date +%s) && how="" && log=$(2)_$(3).out && \
  $(call equiv_job,$(2)_$(3),$(3),$(or $(7),in/ref/$(3).v),in/$(2)/$(3).v,$(4),$(5),$(if $(6),--hints $(6)/stages),$(if $(6),$(EQUIV_DIRECT_BUDGET))); \
  status=$$?; \
  $(if $(6),if [ $$status -eq 2 ]; then \
    how=" through its guide"; log=guide_$(3).out; \
    if [ -f guide_$(3).passed ]; then \
      status=0; \
    else \
      $(call equiv_job,guide_$(3),$(3),in/ref/$(3).v,$(6)/$(3).v,$(4),$(5),--hints $(6)/stages); \
      status=$$?; [ $$status -ne 0 ] || touch guide_$(3).passed; \
    fi; \
    if [ $$status -eq 0 ]; then \
      log=$(2)_$(3)_guide.out; \
      $(call equiv_job,$(2)_$(3)_guide,$(3),$(6)/$(3).v,in/$(2)/$(3).v,$(4),$(5),--netlist-reference,$(EQUIV_GUIDE_BUDGET),$(EQUIV_GUIDE_SEARCH)); \
      status=$$?; \
    fi; \
  fi;) \
  wall=$$(( $$(date +%s) - start )); \
  if [ $$status -eq 0 ]; then \
    echo "[pass] equiv $(2) $(3)$$how, $$wall s" | tee -a summary.txt; \
  else \
    grep -h 'Verdict' $$log || tail -n 5 $$log; \
    echo "[FAIL] equiv $(2) $(3)$$how, exit $$status after $$wall s, log in $(EQUIV_ROOT)/$(1)/$$log" \
      | tee -a summary.txt; \
    exit 1; \
  fi )
endef

# Each unit of the netlist is proved against its own reference, and the top against the
# reference whose units are black boxes, compared at their pins. Unit inputs that the unit's
# netlist never reads are tied to zero at the top on both sides (split_netlist.py).
# With KEPT, every bit that the RTL marks dont_touch or keep must be a register or net of its own
# name in the netlist, and both designs get it as an output (kept_taps.py). The proof with free
# registers would otherwise pass a netlist that merged equal copies. The layout renames nets in
# its repair, so a routed netlist is checked for the marked registers alone.
# $(call equiv_netlist,NAME,TOP,SDC,RESET,UNITS,LABEL,NETLIST[,KEPT])
define equiv_netlist
( if [ ! -f $(7) ]; then \
    echo "[FAIL] equiv $(6) $(1): $(7) missing" | tee -a $(EQUIV_ROOT)/$(1)/summary.txt; exit 1; \
  fi; \
  if ! $(PYTHON) tools/split_netlist.py $(7) --top $(2) --units '$(5)' \
       --references $(EQUIV_ROOT)/$(1)/in/ref --out $(EQUIV_ROOT)/$(1)/in/$(6) \
       > $(EQUIV_ROOT)/$(1)/$(6)_split.log 2>&1; then \
    cat $(EQUIV_ROOT)/$(1)/$(6)_split.log; \
    echo "[FAIL] equiv $(6) $(1): $(7) does not keep the units apart" | tee -a $(EQUIV_ROOT)/$(1)/summary.txt; \
    exit 1; \
  fi; \
  $(if $(8),if ! $(PYTHON) tools/kept_taps.py --sources $(8) --top $(2) \
       --findings $(EQUIV_ROOT)/$(1)/in/ref/$(2).v.findings --netlist $(EQUIV_ROOT)/$(1)/in/$(6)/$(2).v \
       --reference $(EQUIV_ROOT)/$(1)/in/$(6)/$(2).reference.v --map $(EQUIV_ROOT)/$(1)/$(6)_kept_taps.txt \
       $(if $(filter routed,$(6)),--registers-only) \
       > $(EQUIV_ROOT)/$(1)/$(6)_kept.log 2>&1; then \
    cat $(EQUIV_ROOT)/$(1)/$(6)_kept.log; \
    echo "[FAIL] equiv $(6) $(1): $(7) does not keep the marked registers and nets" \
      | tee -a $(EQUIV_ROOT)/$(1)/summary.txt; \
    exit 1; \
  fi; \
  echo "note: $(6) $(1): $$(cat $(EQUIV_ROOT)/$(1)/$(6)_kept.log)" | tee -a $(EQUIV_ROOT)/$(1)/summary.txt;) \
  status=0; \
  $(foreach unit,$(5),$(call equiv_proof,$(1),$(6),$(unit),$(3),$(4),in/guide/$(unit)) || status=1;) \
  $(call equiv_proof,$(1),$(6),$(2),$(3),$(4),,in/$(6)/$(2).reference.v) || status=1; \
  exit $$status )
endef

# KEPT (any word) turns on the check of marked registers and nets, for a flat netlist only.
# $(call equiv_build,NAME,FILELIST,TOP,PARAMETERS,SDC,RESET,UNITS,SYNTHESIZED,ROUTED[,KEPT])
define equiv_build
$(if $(and $(7),$(10)),$(error equiv $(1): marked registers are checked in a flat netlist only))
	@rm -rf $(EQUIV_ROOT)/$(1)
$(call equiv_references,$(1),$(2),$(3),$(4),$(7))
$(call equiv_guides,$(1),$(2),$(5),$(7))
	@status=0; \
	$(if $(filter synth,$(EQUIV_NETLISTS)),$(call equiv_netlist,$(1),$(3),$(5),$(6),$(7),synth,$(8),$(if $(10),$(2))) || status=1;) \
	$(if $(filter routed,$(EQUIV_NETLISTS)),$(call equiv_netlist,$(1),$(3),$(5),$(6),$(7),routed,$(9),$(if $(10),$(2))) || status=1;,\
	  echo "note: the routed netlist of $(1) is not proved (EQUIV_NETLISTS=$(EQUIV_NETLISTS))";) \
	exit $$status
endef

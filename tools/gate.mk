GATE_JOBS ?= 4

# The netlist starts from X with the kit's cell models and the macros' simulation models.
# $(call gate_sim,FILELIST,TOP,NETLIST,DIR,SEED)
define gate_sim
	@test -f $(3) || { echo "[FAIL] gate sim $(2): $(3) missing"; exit 1; }
$(call sim_checked,gate sim $(2) seed $(5),$(4)/sim.log,\
  timeout $(SIM_TIMEOUT) $(POPPY) sim -nospecify $(CELL_MODELS) $(3) -f $(1) --top $(2) --seed $(5))
endef

# The C++ harness runs on the netlist in two states. Every register, cell and macro output starts
# at a value drawn from the seed of the case, because zero would hide a missing reset.
GATE_VERILATE_OPTIONS := --cc --exe --build -j $(GATE_JOBS) --assert -Wno-fatal -Wno-lint \
  -Wno-SPECIFYIGN --no-timing --timescale 1ns/1ps --x-assign unique --x-initial unique
GATE_START_RANDOM := +verilator+rand+reset+2

# $(call gate_test,FILELIST,TOP,NETLIST,DIR,SOURCES,CFLAGS,LIST)
define gate_test
	@test -f $(3) || { echo "[FAIL] gate test $(2): $(3) missing"; exit 1; }
	@rm -rf $(4)/logs $(4)/run.log
	@mkdir -p $(4)
	@start=$$(date +%s); \
	if ! $(SIM_VERILATE) $(GATE_VERILATE_OPTIONS) $(CELL_MODELS) $(3) -f $(1) --top-module $(2) \
	    $(abspath $(5)) -CFLAGS "$(6)" --Mdir $(4) -o sim > $(4)/build.log 2>&1; then \
	  tail -n 30 $(4)/build.log; echo "[FAIL] gate test $(2): build, log in $(4)/build.log"; exit 1; \
	fi; \
	built=$$(date +%s); \
	( cd $(4) && timeout $(SIM_TIMEOUT) ./sim --list $(abspath $(7)) --jobs 1 --logs logs \
	    $(GATE_START_RANDOM) ) > $(4)/run.log 2>&1; status=$$?; \
	finished=$$(date +%s); \
	if [ $$status -eq 0 ]; then echo "[pass] gate test $(2)"; \
	else tail -n 30 $(4)/run.log; echo "[FAIL] gate test $(2), log in $(4)/run.log"; fi; \
	echo "build $$(( built - start )) s, run $$(( finished - built )) s"; \
	grep -h '^cycles' $(4)/logs/*.log 2>/dev/null; \
	exit $$status
endef

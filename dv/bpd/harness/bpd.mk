BPD_HARNESS_DIR := dv/bpd/harness
BPD_BUILD := build/bpd_harness
BPD_SIM_BUILD := build/bpd_harness_sim
BPD_JOBS ?= $(NPROC)
BPD_SIM ?= simulator
BPD_TYPES ?= 0 1
BPD_TOP_LIST ?= dv/tests/cases/bpd_top.list
BPD_PERF_LIST ?= dv/tests/cases/bpd_perf.list
BPD_FILELISTS := -f rtl/sar_bpd.f -f rtl/sar_bpd_chk.f
BPD_HARNESS_SV := $(addprefix $(BPD_HARNESS_DIR)/,sar_bpd_cover.sv sar_bpd_cover_bind.sv)
BPD_ONLY ?=
BPD_ARGS ?=

BPD_HARNESS_COMMON := \
  $(addprefix $(BPD_HARNESS_DIR)/,harness.cpp bench.cpp tests.cpp) dv/common/case_runner.cc \
  $(filter-out %/test_bpd_model.cc %_test.cc, \
    $(wildcard dv/bpd/model/*.cc dv/bpd/sampler/*.cc dv/bpd/check/*.cc))
BPD_HARNESS_CXX := $(BPD_HARNESS_COMMON) $(BPD_HARNESS_DIR)/dut_verilated.cpp
BPD_HARNESS_HEADERS := $(wildcard $(BPD_HARNESS_DIR)/*.h dv/common/*.h dv/bpd/model/*.h \
  dv/bpd/sampler/*.h dv/bpd/check/*.h)
BPD_CFLAGS := -std=c++17 -O2

# one binary per check type; every register and RAM bit starts unknown, and reset must clear
# the state
bpd_verilate_options = --cc --exe --build -j $(BPD_JOBS) --assert -Wno-fatal -Wno-lint \
  --x-assign unique --x-initial unique --top-module sar_bpd -GCheckType=$(1) $(BPD_FILELISTS) \
  $(BPD_HARNESS_SV) $(abspath $(BPD_HARNESS_CXX)) -CFLAGS "$(BPD_CFLAGS) -DBPD_CHECK_TYPE=$(1)" \
  -o sim
BPD_COVERAGE_DIR := $(BPD_BUILD)/coverage
BPD_COVERAGE_TYPES ?= 0 1
BPD_COVERAGE_TARGET ?= 90
bpd_coverage_type_dir = $(BPD_COVERAGE_DIR)/type_$(1)
BPD_COVERAGE_MERGED_LABEL = bpd coverage, check types $(BPD_COVERAGE_TYPES) merged

bpd_binary = $(if $(filter simulator,$(BPD_SIM)),$(BPD_SIM_BUILD)/sim_$(1)/sim, \
  $(BPD_BUILD)/verilator_$(1)/sim)
BPD_SIM_LABEL := $(if $(filter simulator,$(BPD_SIM)),simulator,Verilator)

# every cp_ label of the cover module must appear in the merged data with a count above zero
BPD_COVER_MODULE := $(BPD_HARNESS_DIR)/sar_bpd_cover.sv
BPD_COVER_POINTS = awk \
  'FNR == NR { if (match($$0, /^[ \t]*cp_[a-z0-9_]+[ \t]*:/)) { \
      name = substr($$0, RSTART, RLENGTH); gsub(/[ \t:]/, "", name); order[++m] = name } next } \
   index($$0, "\001page\002v_user/sar_bpd_cover\001") { \
      start = index($$0, "\001o\002") + 3; name = substr($$0, start); \
      name = substr(name, 1, index(name, "\001") - 1); hits[name] += $$NF; found++ } \
   END { n = 0; missed = ""; \
         for (i = 1; i <= m; i++) if (hits[order[i]] > 0) n++; else missed = missed " " order[i]; \
         printf "cover points: %d of %d hit\n", n, m; \
         if (missed != "") printf "unhit cover points:%s\n", missed; \
         exit (!m || !found || n < m) }'

# lines and branches of the block's own RTL, without the RAM wrapper and the checkers
BPD_COVERAGE_COUNT = awk -F '[:,]' -v target=$(BPD_COVERAGE_TARGET) \
  '/^SF:/ { own = ($$0 ~ /rtl\/bpd\/sar_bpd/ && $$0 !~ /\/bind\// && $$0 !~ /_chk/) } \
   own && /^DA:/ { n++; if ($$3 > 0) h++ } own && /^BRDA:/ { b++; if ($$5 > 0) c++ } \
   END { if (!n || !b) { print "bpd coverage: no line of the sar_bpd RTL in the data"; exit 1 } \
         printf "bpd coverage: lines %d of %d (%.1f%%), branches %d of %d (%.1f%%), target %d%%\n", \
           h, n, 100 * h / n, c, b, 100 * c / b, target; \
         exit (100 * h < target * n || 100 * c < target * b) }'

# the result lines of one case list run on one binary: list, binary, log, label
define bpd_run_list
  $(2) --list $(1) --jobs $(BPD_JOBS) --logs $(dir $(2))$(3) $(if $(BPD_ONLY),--only '$(BPD_ONLY)') \
    $(BPD_ARGS) > $(dir $(2))$(3).log 2>&1; \
  status=$$?; grep -E '^(FAIL|bpd top|target )|^  error' $(dir $(2))$(3).log; \
  if [ $$status -eq 0 ]; then echo "[pass] $(4)"; \
  else echo "[FAIL] $(4), log in $(dir $(2))$(3).log"; exit 1; fi
endef

.PHONY: bpd-top-build bpd-top-build-sim bpd-top-build-verilator bpd-top-test bpd-top-perf \
  bpd-coverage bpd-top-dry

bpd-top-build: bpd-top-build-sim bpd-top-build-verilator

bpd-top-build-verilator: $(addprefix bpd-top-build-verilator-,$(BPD_TYPES))
bpd-top-build-verilator-%:
	@mkdir -p $(BPD_BUILD)/verilator_$*
	@$(VERILATOR) $(call bpd_verilate_options,$*) --Mdir $(BPD_BUILD)/verilator_$* \
	  > $(BPD_BUILD)/verilator_$*/build.log 2>&1 \
	  && echo "[pass] bpd top build, Verilator, check type $*" \
	  || { tail -n 40 $(BPD_BUILD)/verilator_$*/build.log; \
	       echo "[FAIL] bpd top build, Verilator, check type $*"; exit 1; }

bpd-top-build-sim: $(addprefix bpd-top-build-sim-,$(BPD_TYPES))
bpd-top-build-sim-%:
	@mkdir -p $(BPD_SIM_BUILD)/sim_$*
	@$(SIM_VERILATE) $(call bpd_verilate_options,$*) --Mdir $(BPD_SIM_BUILD)/sim_$* \
	  > $(BPD_SIM_BUILD)/sim_$*/build.log 2>&1 \
	  && echo "[pass] bpd top build, simulator, check type $*" \
	  || { tail -n 40 $(BPD_SIM_BUILD)/sim_$*/build.log; \
	       echo "[FAIL] bpd top build, simulator, check type $*"; exit 1; }

bpd_comma := ,
BPD_BUILD_GOAL := $(if $(filter simulator,$(BPD_SIM)),bpd-top-build-sim,bpd-top-build-verilator)

bpd-top-test: $(addprefix bpd-top-test-,$(BPD_TYPES))
bpd-top-test-%: $(BPD_BUILD_GOAL)-%
	@$(call bpd_run_list,$(BPD_TOP_LIST),$(strip $(call bpd_binary,$*)),top,bpd top tests$(bpd_comma) \
	  $(BPD_SIM_LABEL)$(bpd_comma) check type $*)

bpd-top-perf: $(addprefix bpd-top-perf-,$(BPD_TYPES))
bpd-top-perf-%: $(BPD_BUILD_GOAL)-%
	@$(call bpd_run_list,$(BPD_PERF_LIST),$(strip $(call bpd_binary,$*)),perf,bpd perf \
	  tests$(bpd_comma) $(BPD_SIM_LABEL)$(bpd_comma) check type $*)

# lines, branches and cover points of the coverage.dat in one folder: folder, label
define bpd_coverage_check
  awk 'index($$0, "\001t\002user\001") == 0' $(1)/coverage.dat > $(1)/lines.dat || status=1; \
  $(VERILATOR_COVERAGE) --write-info $(1)/coverage.info $(1)/lines.dat || status=1; \
  $(BPD_COVERAGE_COUNT) $(1)/coverage.info || status=1; \
  $(BPD_COVER_POINTS) $(BPD_COVER_MODULE) $(1)/coverage.dat || status=1; \
  if [ $$status -eq 0 ]; then echo "[pass] $(2)"; else echo "[FAIL] $(2)"; exit 1; fi
endef

# each check type must meet the targets on its own, and the merge is reported as well.
# Verilator names a module whose parameters differ between the types apart in each build
# (sar_bpd_check__C0), so that suffix is dropped to let the same point of both types add up.
bpd-coverage: $(addprefix bpd-coverage-,$(BPD_COVERAGE_TYPES))
	@mkdir -p $(BPD_COVERAGE_DIR)/merged
	@rm -f $(BPD_COVERAGE_DIR)/merged/*.dat $(BPD_COVERAGE_DIR)/merged/coverage.info
	@status=0; for type in $(BPD_COVERAGE_TYPES); do \
	    sed 's/\(\x01page\x02v_[a-z]*\/[a-z0-9_]*\)__[A-Za-z0-9]*/\1/' \
	      $(call bpd_coverage_type_dir,$$type)/coverage.dat \
	      > $(BPD_COVERAGE_DIR)/merged/type_$$type.dat || status=1; \
	  done; \
	  $(VERILATOR_COVERAGE) --write $(BPD_COVERAGE_DIR)/merged/coverage.dat \
	    $(addprefix $(BPD_COVERAGE_DIR)/merged/type_,$(addsuffix .dat,$(BPD_COVERAGE_TYPES))) \
	    || status=1; \
	  $(call bpd_coverage_check,$(BPD_COVERAGE_DIR)/merged,$(BPD_COVERAGE_MERGED_LABEL))

bpd-coverage-%:
	@mkdir -p $(call bpd_coverage_type_dir,$*)/data
	@rm -f $(call bpd_coverage_type_dir,$*)/data/*.dat $(call bpd_coverage_type_dir,$*)/*.dat \
	  $(call bpd_coverage_type_dir,$*)/coverage.info
	@$(VERILATOR) $(call bpd_verilate_options,$*) --coverage-line --coverage-user \
	  --Mdir $(call bpd_coverage_type_dir,$*) > $(call bpd_coverage_type_dir,$*)/build.log 2>&1 \
	  || { tail -n 40 $(call bpd_coverage_type_dir,$*)/build.log; \
	       echo "[FAIL] bpd coverage build, check type $*"; exit 1; }
	@status=0; BPD_COVERAGE_DIR=$(abspath $(call bpd_coverage_type_dir,$*)/data) \
	  $(call bpd_coverage_type_dir,$*)/sim --list $(BPD_TOP_LIST) --jobs $(BPD_JOBS) \
	  --logs $(call bpd_coverage_type_dir,$*)/logs $(BPD_ARGS) \
	  > $(call bpd_coverage_type_dir,$*)/top.log 2>&1 || status=1; \
	  grep -E '^(FAIL|bpd top)' $(call bpd_coverage_type_dir,$*)/top.log; \
	  $(VERILATOR_COVERAGE) --write $(call bpd_coverage_type_dir,$*)/coverage.dat \
	    $(call bpd_coverage_type_dir,$*)/data/*.dat || status=1; \
	  $(call bpd_coverage_check,$(call bpd_coverage_type_dir,$*),bpd coverage$(bpd_comma) \
	  check type $*)

# C++ only, the model played against itself in place of the design
.PRECIOUS: $(BPD_BUILD)/dry_%/sim
$(BPD_BUILD)/dry_%/sim: $(BPD_HARNESS_COMMON) $(BPD_HARNESS_HEADERS)
	@mkdir -p $(dir $@)
	$(CXX) $(BPD_CFLAGS) -Wall -Wextra -DBPD_DRY -DBPD_CHECK_TYPE=$* $(BPD_HARNESS_COMMON) -o $@

bpd-top-dry: $(addprefix bpd-top-dry-,$(BPD_TYPES))
bpd-top-dry-%: $(BPD_BUILD)/dry_%/sim
	@$(call bpd_run_list,$(BPD_TOP_LIST),$<,top,bpd top dry$(bpd_comma) check type $*)

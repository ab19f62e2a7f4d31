RFS_HARNESS_DIR := dv/rfs/harness
RFS_BUILD := build/rfs_harness
RFS_SIM_BUILD := build/rfs_harness_sim
RFS_JOBS ?= $(NPROC)
RFS_SIM ?= simulator
RFS_TOP_LIST ?= dv/tests/cases/rfs_top.list
RFS_PERF_LIST ?= dv/tests/cases/rfs_perf.list
RFS_FILELISTS := -f rtl/sar_rfs.f -f rtl/sar_rfs_chk.f
RFS_HARNESS_SV := $(addprefix dv/rfs/harness/,sar_rfs_cover.sv sar_rfs_cover_bind.sv)
RFS_ONLY ?=
RFS_LABEL ?= rfs top
RFS_ARGS ?=

RFS_HARNESS_COMMON := \
  $(addprefix $(RFS_HARNESS_DIR)/,harness.cpp bench.cpp tests.cpp) dv/common/case_runner.cc \
  $(filter-out %/test_rfs_model.cc %_test.cc,$(wildcard dv/rfs/model/*.cc dv/rfs/sampler/*.cc))
RFS_HARNESS_CXX := $(RFS_HARNESS_COMMON) $(RFS_HARNESS_DIR)/dut_verilated.cpp
RFS_HARNESS_HEADERS := $(wildcard $(RFS_HARNESS_DIR)/*.h dv/common/*.h dv/rfs/model/*.h \
  dv/rfs/sampler/*.h sw/sar_rfs_regs.h)
RFS_CFLAGS := -std=c++17 -O2

# random start state: every register and RAM bit starts unknown, and reset must clear the state
RFS_VERILATE_OPTIONS := --cc --exe --build -j $(RFS_JOBS) --assert -Wno-fatal -Wno-lint \
  --x-assign unique --x-initial unique --top-module sar_rfs $(RFS_FILELISTS) $(RFS_HARNESS_SV) \
  $(abspath $(RFS_HARNESS_CXX)) -CFLAGS "$(RFS_CFLAGS)" -o sim
RFS_VERILATOR_BUILD = $(VERILATOR) $(RFS_VERILATE_OPTIONS) --Mdir $(RFS_BUILD)/verilator
RFS_COVERAGE_BUILD = $(VERILATOR) $(RFS_VERILATE_OPTIONS) --coverage-line --coverage-user \
  --Mdir $(RFS_BUILD)/coverage
RFS_SIM_VERILATE = $(SIM_VERILATE) $(RFS_VERILATE_OPTIONS) --Mdir $(RFS_SIM_BUILD)/sim
RFS_COVERAGE_DIR := $(RFS_BUILD)/coverage
RFS_COVERAGE_TARGET ?= 90

RFS_SIM_BINARY := $(strip $(if $(filter simulator,$(RFS_SIM)), \
  $(RFS_SIM_BUILD)/sim/sim,$(RFS_BUILD)/verilator/sim))

# every cp_ label of the cover module must appear in the merged data with a count above zero
RFS_COVER_MODULE := $(RFS_HARNESS_DIR)/sar_rfs_cover.sv
RFS_COVER_POINTS = awk \
  'FNR == NR { if (match($$0, /^[ \t]*cp_[a-z0-9_]+[ \t]*:/)) { \
      name = substr($$0, RSTART, RLENGTH); gsub(/[ \t:]/, "", name); order[++m] = name } next } \
   index($$0, "\001page\002v_user/sar_rfs_cover\001") { \
      start = index($$0, "\001o\002") + 3; name = substr($$0, start); \
      name = substr(name, 1, index(name, "\001") - 1); hits[name] += $$NF; found++ } \
   END { n = 0; missed = ""; \
         for (i = 1; i <= m; i++) if (hits[order[i]] > 0) n++; else missed = missed " " order[i]; \
         printf "cover points: %d of %d hit\n", n, m; \
         if (missed != "") printf "unhit cover points:%s\n", missed; \
         exit (!m || !found || n < m) }'

# lines and branches of the block's own RTL, without the RAM wrapper and the checkers
RFS_COVERAGE_COUNT = awk -F '[:,]' -v target=$(RFS_COVERAGE_TARGET) \
  '/^SF:/ { own = ($$0 ~ /rtl\/rfs\/sar_rfs/ && $$0 !~ /\/bind\// && $$0 !~ /_chk/) } \
   own && /^DA:/ { n++; if ($$3 > 0) h++ } own && /^BRDA:/ { b++; if ($$5 > 0) c++ } \
   END { if (!n || !b) { print "rfs coverage: no line of the sar_rfs RTL in the data"; exit 1 } \
         printf "rfs coverage: lines %d of %d (%.1f%%), branches %d of %d (%.1f%%), target %d%%\n", \
           h, n, 100 * h / n, c, b, 100 * c / b, target; \
         exit (100 * h < target * n || 100 * c < target * b) }'

.PHONY: rfs-top-build rfs-top-build-sim rfs-top-build-verilator rfs-top-test rfs-top-perf \
  rfs-coverage rfs-top-dry

rfs-top-build: rfs-top-build-sim rfs-top-build-verilator

rfs-top-build-verilator:
	@mkdir -p $(RFS_BUILD)/verilator
	@$(RFS_VERILATOR_BUILD) > $(RFS_BUILD)/verilator/build.log 2>&1 \
	  && echo "[pass] $(RFS_LABEL) build, Verilator" \
	  || { tail -n 40 $(RFS_BUILD)/verilator/build.log; \
	       echo "[FAIL] $(RFS_LABEL) build, Verilator"; exit 1; }

rfs-top-build-sim:
	@mkdir -p $(RFS_SIM_BUILD)/sim
	@$(RFS_SIM_VERILATE) > $(RFS_SIM_BUILD)/build.log 2>&1 \
	  && echo "[pass] $(RFS_LABEL) build, simulator" \
	  || { tail -n 40 $(RFS_SIM_BUILD)/build.log; echo "[FAIL] $(RFS_LABEL) build, simulator"; exit 1; }

rfs-top-test: $(if $(filter simulator,$(RFS_SIM)),rfs-top-build-sim,rfs-top-build-verilator)
	@$(RFS_SIM_BINARY) --list $(RFS_TOP_LIST) --jobs $(RFS_JOBS) --logs $(dir $(RFS_SIM_BINARY))logs \
	  $(if $(RFS_ONLY),--only '$(RFS_ONLY)') $(RFS_ARGS) > $(dir $(RFS_SIM_BINARY))top.log 2>&1; \
	  status=$$?; grep -E '^(FAIL|rfs top:|target )|^  error' $(dir $(RFS_SIM_BINARY))top.log; \
	  if [ $$status -eq 0 ]; then echo "[pass] $(RFS_LABEL) tests"; \
	  else echo "[FAIL] $(RFS_LABEL) tests, log in $(dir $(RFS_SIM_BINARY))top.log"; exit 1; fi

rfs-top-perf: $(if $(filter simulator,$(RFS_SIM)),rfs-top-build-sim,rfs-top-build-verilator)
	@$(RFS_SIM_BINARY) --list $(RFS_PERF_LIST) --jobs $(RFS_JOBS) --logs $(dir $(RFS_SIM_BINARY))perf \
	  $(if $(RFS_ONLY),--only '$(RFS_ONLY)') $(RFS_ARGS) > $(dir $(RFS_SIM_BINARY))perf.log 2>&1; \
	  status=$$?; grep -E '^(FAIL|rfs top:|target )|^  error' $(dir $(RFS_SIM_BINARY))perf.log; \
	  if [ $$status -eq 0 ]; then echo "[pass] rfs perf tests"; \
	  else echo "[FAIL] rfs perf tests, log in $(dir $(RFS_SIM_BINARY))perf.log"; exit 1; fi

rfs-coverage:
	@mkdir -p $(RFS_COVERAGE_DIR)/data
	@rm -f $(RFS_COVERAGE_DIR)/data/*.dat $(RFS_COVERAGE_DIR)/*.dat $(RFS_COVERAGE_DIR)/coverage.info
	@$(RFS_COVERAGE_BUILD) > $(RFS_COVERAGE_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(RFS_COVERAGE_DIR)/build.log; echo "[FAIL] rfs coverage build"; exit 1; }
	@RFS_COVERAGE_DIR=$(abspath $(RFS_COVERAGE_DIR)/data) $(RFS_COVERAGE_DIR)/sim \
	  --list $(RFS_TOP_LIST) --jobs $(RFS_JOBS) --logs $(RFS_COVERAGE_DIR)/logs $(RFS_ARGS) \
	  > $(RFS_COVERAGE_DIR)/top.log 2>&1; status=$$?; \
	  grep -E '^(FAIL|rfs top:)' $(RFS_COVERAGE_DIR)/top.log; \
	  $(VERILATOR_COVERAGE) --write $(RFS_COVERAGE_DIR)/merged.dat $(RFS_COVERAGE_DIR)/data/*.dat \
	    || exit 1; \
	  awk 'index($$0, "\001t\002user\001") == 0' $(RFS_COVERAGE_DIR)/merged.dat \
	    > $(RFS_COVERAGE_DIR)/lines.dat; \
	  $(VERILATOR_COVERAGE) --write-info $(RFS_COVERAGE_DIR)/coverage.info \
	    $(RFS_COVERAGE_DIR)/lines.dat || exit 1; \
	  $(RFS_COVERAGE_COUNT) $(RFS_COVERAGE_DIR)/coverage.info; covered=$$?; \
	  $(RFS_COVER_POINTS) $(RFS_COVER_MODULE) $(RFS_COVERAGE_DIR)/merged.dat; points=$$?; \
	  if [ $$status -eq 0 ] && [ $$covered -eq 0 ] && [ $$points -eq 0 ]; then \
	    echo "[pass] rfs coverage"; \
	  else echo "[FAIL] rfs coverage"; exit 1; fi

# C++ only, the model played against itself in place of the design
$(RFS_BUILD)/dry/sim: $(RFS_HARNESS_COMMON) $(RFS_HARNESS_DIR)/dut_model.cpp $(RFS_HARNESS_HEADERS)
	@mkdir -p $(dir $@)
	$(CXX) $(RFS_CFLAGS) -Wall -Wextra $(RFS_HARNESS_COMMON) $(RFS_HARNESS_DIR)/dut_model.cpp -o $@

rfs-top-dry: $(RFS_BUILD)/dry/sim
	@$(RFS_BUILD)/dry/sim --list $(RFS_TOP_LIST) --jobs $(RFS_JOBS) --logs $(RFS_BUILD)/dry/logs \
	  $(if $(RFS_ONLY),--only '$(RFS_ONLY)') $(RFS_ARGS) > $(RFS_BUILD)/dry/top.log 2>&1; \
	  status=$$?; grep -E '^(FAIL|rfs top:|target )|^  error' $(RFS_BUILD)/dry/top.log; \
	  if [ $$status -eq 0 ]; then echo "[pass] rfs top dry"; \
	  else echo "[FAIL] rfs top dry, log in $(RFS_BUILD)/dry/top.log"; exit 1; fi

HARNESS_DIR := dv/harness
HARNESS_BUILD := build/harness
HARNESS_SIM_BUILD ?= build/harness_sim
HARNESS_JOBS ?= $(NPROC)
TOP_SIM ?= simulator
TOP_LIST ?= dv/tests/cases/top.list
TOP_FILELIST ?= rtl/sar_ufd.f
TOP_CHECKERS := rtl/sar_ufd_chk.f
PERF_LIST ?= dv/tests/cases/perf.list
TOP_ONLY ?=
TOP_ARGS ?=

HARNESS_SV := $(addprefix $(HARNESS_DIR)/, \
  sar_corr_mon.sv sar_corr_mon_bind.sv sar_cover.sv sar_cover_bind.sv)
HARNESS_COMMON := \
  $(addprefix $(HARNESS_DIR)/,harness.cpp bench.cpp scoreboard.cpp monitor.cpp tests.cpp) \
  dv/common/case_runner.cc \
  $(filter-out %/test_model.cc %/test_sampler.cc %_test.cc, \
    $(wildcard dv/model/*.cc dv/sampler/*.cc))
HARNESS_CXX := $(HARNESS_COMMON) $(HARNESS_DIR)/dut_verilated.cpp
HARNESS_HEADERS := $(wildcard $(HARNESS_DIR)/*.h dv/common/*.h dv/model/*.h dv/sampler/*.h)
HARNESS_CFLAGS := -std=c++17 -O2
VERILATOR_ROOT_DIR := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)

# every build reads the same options, checkers and harness
TOP_VERILATE_OPTIONS := --cc --exe --build -j $(HARNESS_JOBS) --assert -Wno-fatal -Wno-lint \
  --top-module sar_ufd -f $(TOP_FILELIST) -f $(TOP_CHECKERS) $(HARNESS_SV) $(HARNESS_CXX) \
  -CFLAGS "$(HARNESS_CFLAGS)" -o sim
TOP_VERILATOR_BUILD = $(VERILATOR) $(TOP_VERILATE_OPTIONS) --Mdir $(HARNESS_BUILD)/verilator
TOP_COVERAGE_BUILD = $(VERILATOR) $(TOP_VERILATE_OPTIONS) --coverage-line --coverage-user \
  --Mdir $(HARNESS_BUILD)/coverage
TOP_SIM_BUILD = $(SIM_VERILATE) $(TOP_VERILATE_OPTIONS) --Mdir $(HARNESS_SIM_BUILD)/sim
TOP_COVERAGE_DIR := $(HARNESS_BUILD)/coverage
COVERAGE_TARGET ?= 90

# The cover points sit in the same data as the lines, and --write-info would list them as lines,
# so they are split off before the line and branch report.
TOP_COVERAGE_MERGE = $(VERILATOR_COVERAGE) --write $(TOP_COVERAGE_DIR)/merged.dat
TOP_COVERAGE_SPLIT = awk 'index($$0, "\001t\002user\001") == 0'
TOP_COVERAGE_REPORT = $(VERILATOR_COVERAGE) --write-info $(TOP_COVERAGE_DIR)/coverage.info

# lines and branches of the design, without the checkers and their bind files in rtl/bind
TOP_COVERAGE_COUNT = awk -F '[:,]' -v target=$(COVERAGE_TARGET) \
  '/^SF:/ { own = index($$0, "rtl/bind/") == 0 } \
   own && /^DA:/ { n++; if ($$3 > 0) h++ } own && /^BRDA:/ { b++; if ($$5 > 0) c++ } \
   END { if (!n || !b) { print "top coverage: no line of the design in the data"; exit 1 } \
         printf "top coverage: lines %d of %d (%.1f%%), branches %d of %d (%.1f%%), target %d%%\n", \
           h, n, 100 * h / n, c, b, 100 * c / b, target; \
         exit (100 * h < target * n || 100 * c < target * b) }'

# every cp_ label of the cover module must appear in the merged data with a count above zero
TOP_COVER_MODULE := $(HARNESS_DIR)/sar_cover.sv
TOP_COVER_POINTS = awk \
  'FNR == NR { if (match($$0, /^[ \t]*cp_[a-z0-9_]+[ \t]*:/)) { \
      name = substr($$0, RSTART, RLENGTH); gsub(/[ \t:]/, "", name); order[++m] = name } next } \
   index($$0, "\001page\002v_user/sar_cover\001") { \
      start = index($$0, "\001o\002") + 3; name = substr($$0, start); \
      name = substr(name, 1, index(name, "\001") - 1); hits[name] += $$NF; found++ } \
   END { n = 0; missed = ""; \
         for (i = 1; i <= m; i++) if (hits[order[i]] > 0) n++; else missed = missed " " order[i]; \
         printf "cover points: %d of %d hit\n", n, m; \
         if (missed != "") printf "unhit cover points:%s\n", missed; \
         exit (!m || !found || n < m) }'

TOP_SIM_BINARY := $(strip $(if $(filter simulator,$(TOP_SIM)), \
  $(HARNESS_SIM_BUILD)/sim/sim,$(HARNESS_BUILD)/verilator/sim))

.PHONY: top-build top-build-verilator top-build-sim top-test top-perf top-coverage top-dry

top-build: top-build-sim top-build-verilator

top-build-verilator:
	@mkdir -p $(HARNESS_BUILD)/verilator
	@$(TOP_VERILATOR_BUILD) > $(HARNESS_BUILD)/verilator/build.log 2>&1 \
	  && echo "[pass] top build, Verilator" \
	  || { tail -n 40 $(HARNESS_BUILD)/verilator/build.log; \
	       echo "[FAIL] top build, Verilator"; exit 1; }

top-build-sim:
	@mkdir -p $(HARNESS_SIM_BUILD)/sim
	@$(TOP_SIM_BUILD) > $(HARNESS_SIM_BUILD)/build.log 2>&1 \
	  && echo "[pass] top build, simulator" \
	  || { tail -n 40 $(HARNESS_SIM_BUILD)/build.log; echo "[FAIL] top build, simulator"; exit 1; }

top-test: $(if $(filter simulator,$(TOP_SIM)),top-build-sim,top-build-verilator)
	@$(TOP_SIM_BINARY) --list $(TOP_LIST) --jobs $(HARNESS_JOBS) --logs $(dir $(TOP_SIM_BINARY))logs \
	  $(if $(TOP_ONLY),--only '$(TOP_ONLY)') $(TOP_ARGS) > $(dir $(TOP_SIM_BINARY))top.log 2>&1; \
	  status=$$?; grep -E '^(FAIL|top:)' $(dir $(TOP_SIM_BINARY))top.log; \
	  if [ $$status -eq 0 ]; then echo "[pass] top tests"; \
	  else echo "[FAIL] top tests, log in $(dir $(TOP_SIM_BINARY))top.log"; exit 1; fi

top-perf: $(if $(filter simulator,$(TOP_SIM)),top-build-sim,top-build-verilator)
	$(TOP_SIM_BINARY) --list $(PERF_LIST) --jobs $(HARNESS_JOBS) --logs $(dir $(TOP_SIM_BINARY))perf \
	  $(if $(TOP_ONLY),--only '$(TOP_ONLY)') $(TOP_ARGS)

top-coverage:
	@mkdir -p $(TOP_COVERAGE_DIR)/data
	@rm -f $(TOP_COVERAGE_DIR)/data/*.dat $(TOP_COVERAGE_DIR)/*.dat $(TOP_COVERAGE_DIR)/coverage.info
	@$(TOP_COVERAGE_BUILD) > $(TOP_COVERAGE_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(TOP_COVERAGE_DIR)/build.log; echo "[FAIL] top coverage build"; exit 1; }
	@SAR_COVERAGE_DIR=$(abspath $(TOP_COVERAGE_DIR)/data) $(TOP_COVERAGE_DIR)/sim \
	  --list $(TOP_LIST) --jobs $(HARNESS_JOBS) --logs $(TOP_COVERAGE_DIR)/logs $(TOP_ARGS); \
	  status=$$?; \
	  $(TOP_COVERAGE_MERGE) $(TOP_COVERAGE_DIR)/data/*.dat || exit 1; \
	  $(TOP_COVERAGE_SPLIT) $(TOP_COVERAGE_DIR)/merged.dat > $(TOP_COVERAGE_DIR)/lines.dat; \
	  $(TOP_COVERAGE_REPORT) $(TOP_COVERAGE_DIR)/lines.dat || exit 1; \
	  $(TOP_COVERAGE_COUNT) $(TOP_COVERAGE_DIR)/coverage.info; covered=$$?; \
	  $(TOP_COVER_POINTS) $(TOP_COVER_MODULE) $(TOP_COVERAGE_DIR)/merged.dat; points=$$?; \
	  if [ $$status -eq 0 ] && [ $$covered -eq 0 ] && [ $$points -eq 0 ]; then \
	    echo "[pass] top coverage"; \
	  else echo "[FAIL] top coverage"; exit 1; fi

# C++ only, with a loopback in place of the design
$(HARNESS_BUILD)/dry/sim: $(HARNESS_COMMON) $(HARNESS_DIR)/loopback.cpp $(HARNESS_HEADERS)
	@mkdir -p $(dir $@)
	$(CXX) $(HARNESS_CFLAGS) -g -I$(VERILATOR_ROOT_DIR)/include/vltstd $(HARNESS_COMMON) \
	  $(HARNESS_DIR)/loopback.cpp -o $@

top-dry: $(HARNESS_BUILD)/dry/sim
	$(HARNESS_BUILD)/dry/sim --list dv/tests/cases/dry.list --jobs $(HARNESS_JOBS) \
	  --logs $(HARNESS_BUILD)/dry/logs $(TOP_ARGS)

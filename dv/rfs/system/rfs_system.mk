RFS_SYSTEM_BUILD := build/rfs_system
RFS_SYSTEM_COMMA := ,
RFS_SYSTEM_DIR := dv/rfs/system
RFS_SYSTEM_LIST ?= dv/tests/cases/rfs_system.list
RFS_SYSTEM_SIM ?= simulator
RFS_SYSTEM_JOBS ?= $(NPROC)
RFS_SYSTEM_ARGS ?=
RFS_SYSTEM_LONG_ARGS ?= runs=6 rounds=160

RFS_SYSTEM_CXX := $(addprefix $(RFS_SYSTEM_DIR)/,system.cc patch.cc) dv/common/case_runner.cc \
  dv/rfs/sampler/sar_rfs_sampler.cc dv/model/sar_model.cc dv/sampler/sar_sampler.cc
RFS_SYSTEM_SELFTEST_CXX := $(addprefix $(RFS_SYSTEM_DIR)/,selftest.cc patch.cc) \
  dv/rfs/sampler/sar_rfs_sampler.cc dv/model/sar_model.cc dv/sampler/sar_sampler.cc
RFS_SYSTEM_HEADERS := $(wildcard $(RFS_SYSTEM_DIR)/*.h dv/rfs/sampler/*.h dv/model/*.h \
  dv/sampler/*.h dv/common/*.h dv/rfs/model/sar_rfs_isa.h dv/rfs/model/sar_rfs_map.h sw/sar_rfs_regs.h)
RFS_SYSTEM_CFLAGS := -std=c++17 -O2

# both designs and the sequencer's bound checkers in one model
RFS_SYSTEM_FILELIST := $(RFS_SYSTEM_DIR)/tb.f
RFS_SYSTEM_OPTIONS := --cc --exe --build -j $(RFS_SYSTEM_JOBS) --assert -Wno-fatal -Wno-lint \
  --top-module tb_rfs_system -f $(RFS_SYSTEM_FILELIST) $(abspath $(RFS_SYSTEM_CXX)) \
  -CFLAGS "$(RFS_SYSTEM_CFLAGS)" -o sim
RFS_SYSTEM_SIM_BINARY := $(strip $(if $(filter simulator,$(RFS_SYSTEM_SIM)), \
  $(RFS_SYSTEM_BUILD)/sim/sim,$(RFS_SYSTEM_BUILD)/verilator/sim))

.PHONY: rfs-system-selftest rfs-system-build rfs-system-build-sim rfs-system-build-verilator \
  rfs-system-test rfs-system-long rfs-system-coverage

$(RFS_SYSTEM_BUILD)/selftest/selftest: $(RFS_SYSTEM_SELFTEST_CXX) $(RFS_SYSTEM_HEADERS)
	@mkdir -p $(dir $@)
	$(CXX) $(RFS_SYSTEM_CFLAGS) -Wall -Wextra -o $@ $(RFS_SYSTEM_SELFTEST_CXX)

rfs-system-selftest: $(RFS_SYSTEM_BUILD)/selftest/selftest
	$(call checked,rfs system selftest,$(RFS_SYSTEM_BUILD)/selftest/selftest.log,\
	  $(RFS_SYSTEM_BUILD)/selftest/selftest)

rfs-system-build: rfs-system-build-sim rfs-system-build-verilator

rfs-system-build-sim:
	$(call checked,rfs system build$(RFS_SYSTEM_COMMA) simulator,$(RFS_SYSTEM_BUILD)/sim/build.log,\
	  $(SIM_VERILATE) $(RFS_SYSTEM_OPTIONS) --Mdir $(RFS_SYSTEM_BUILD)/sim)

rfs-system-build-verilator:
	$(call checked,rfs system build$(RFS_SYSTEM_COMMA) Verilator,$(RFS_SYSTEM_BUILD)/verilator/build.log,\
	  $(VERILATOR) $(RFS_SYSTEM_OPTIONS) --Mdir $(RFS_SYSTEM_BUILD)/verilator)

RFS_SYSTEM_BUILD_GOAL := $(if $(filter simulator,$(RFS_SYSTEM_SIM)),rfs-system-build-sim,rfs-system-build-verilator)

rfs-system-test: rfs-system-selftest $(RFS_SYSTEM_BUILD_GOAL)
	$(call checked,rfs system test,$(RFS_SYSTEM_BUILD)/test.log,\
	  $(RFS_SYSTEM_SIM_BINARY) --list $(RFS_SYSTEM_LIST) --jobs $(RFS_SYSTEM_JOBS) \
	    --logs $(RFS_SYSTEM_BUILD)/logs $(RFS_SYSTEM_ARGS))
	@grep -E '^(PASS|FAIL|NOT CHECKED|rfs system:)' $(RFS_SYSTEM_BUILD)/test.log

rfs-system-long: $(RFS_SYSTEM_BUILD_GOAL)
	$(call checked,rfs system long,$(RFS_SYSTEM_BUILD)/long.log,\
	  $(RFS_SYSTEM_SIM_BINARY) --list $(RFS_SYSTEM_LIST) --jobs $(RFS_SYSTEM_JOBS) \
	    --logs $(RFS_SYSTEM_BUILD)/long $(RFS_SYSTEM_LONG_ARGS) $(RFS_SYSTEM_ARGS))
	@grep -E '^(PASS|FAIL|NOT CHECKED|rfs system:)' $(RFS_SYSTEM_BUILD)/long.log

# line and branch coverage of both designs under Verilator, outside CI
RFS_SYSTEM_COVERAGE := $(RFS_SYSTEM_BUILD)/coverage
rfs-system-coverage:
	@mkdir -p $(RFS_SYSTEM_COVERAGE)/data
	@rm -f $(RFS_SYSTEM_COVERAGE)/data/*.dat
	$(call checked,rfs system coverage build,$(RFS_SYSTEM_COVERAGE)/build.log,\
	  $(VERILATOR) $(RFS_SYSTEM_OPTIONS) --coverage-line --Mdir $(RFS_SYSTEM_COVERAGE))
	$(call checked,rfs system coverage run,$(RFS_SYSTEM_COVERAGE)/run.log,\
	  SAR_COVERAGE_DIR=$(abspath $(RFS_SYSTEM_COVERAGE)/data) $(RFS_SYSTEM_COVERAGE)/sim \
	    --list $(RFS_SYSTEM_LIST) --jobs $(RFS_SYSTEM_JOBS) --logs $(RFS_SYSTEM_COVERAGE)/logs \
	    $(RFS_SYSTEM_ARGS))
	$(call coverage_info,$(RFS_SYSTEM_COVERAGE),$(RFS_SYSTEM_COVERAGE)/data/*.dat)

BPD_SYSTEM_BUILD := build/bpd_system
BPD_SYSTEM_COMMA := ,
BPD_SYSTEM_DIR := dv/bpd/system
BPD_SYSTEM_LIST ?= dv/tests/cases/bpd_system.list
BPD_SYSTEM_SIM ?= simulator
BPD_SYSTEM_JOBS ?= $(NPROC)
BPD_SYSTEM_ARGS ?=

BPD_SYSTEM_COMMON := $(BPD_SYSTEM_DIR)/experiment.cc dv/bpd/model/sar_bpd_model.cc \
  dv/bpd/sampler/sar_bpd_sampler.cc dv/bpd/check/sar_bpd_graph.cc
BPD_SYSTEM_CXX := $(BPD_SYSTEM_DIR)/system.cc dv/common/case_runner.cc $(BPD_SYSTEM_COMMON)
BPD_SYSTEM_SELFTEST_CXX := $(BPD_SYSTEM_DIR)/selftest.cc $(BPD_SYSTEM_COMMON)
BPD_SYSTEM_HEADERS := $(wildcard $(BPD_SYSTEM_DIR)/*.h dv/bpd/model/*.h dv/bpd/sampler/*.h \
  dv/bpd/check/*.h dv/common/*.h)
BPD_SYSTEM_CFLAGS := -std=c++17 -O2

# both decoders and their bound checkers in one model
BPD_SYSTEM_FILELIST := $(BPD_SYSTEM_DIR)/tb.f
BPD_SYSTEM_OPTIONS := --cc --exe --build -j $(BPD_SYSTEM_JOBS) --assert -Wno-fatal -Wno-lint \
  --top-module tb_bpd_pair -f $(BPD_SYSTEM_FILELIST) $(abspath $(BPD_SYSTEM_CXX)) \
  -CFLAGS "$(BPD_SYSTEM_CFLAGS)" -o sim
BPD_SYSTEM_SIM_BINARY := $(strip $(if $(filter simulator,$(BPD_SYSTEM_SIM)), \
  $(BPD_SYSTEM_BUILD)/sim/sim,$(BPD_SYSTEM_BUILD)/verilator/sim))

.PHONY: bpd-system-selftest bpd-system-build bpd-system-build-sim bpd-system-build-verilator \
  bpd-system-test

$(BPD_SYSTEM_BUILD)/selftest/selftest: $(BPD_SYSTEM_SELFTEST_CXX) $(BPD_SYSTEM_HEADERS)
	@mkdir -p $(dir $@)
	$(CXX) $(BPD_SYSTEM_CFLAGS) -Wall -Wextra -o $@ $(BPD_SYSTEM_SELFTEST_CXX)

bpd-system-selftest: $(BPD_SYSTEM_BUILD)/selftest/selftest
	$(call checked,bpd system selftest,$(BPD_SYSTEM_BUILD)/selftest/selftest.log,\
	  $(BPD_SYSTEM_BUILD)/selftest/selftest)

bpd-system-build: bpd-system-build-sim bpd-system-build-verilator

bpd-system-build-sim:
	$(call checked,bpd system build$(BPD_SYSTEM_COMMA) simulator,$(BPD_SYSTEM_BUILD)/sim/build.log,\
	  $(SIM_VERILATE) $(BPD_SYSTEM_OPTIONS) --Mdir $(BPD_SYSTEM_BUILD)/sim)

bpd-system-build-verilator:
	$(call checked,bpd system build$(BPD_SYSTEM_COMMA) Verilator,$(BPD_SYSTEM_BUILD)/verilator/build.log,\
	  $(VERILATOR) $(BPD_SYSTEM_OPTIONS) --Mdir $(BPD_SYSTEM_BUILD)/verilator)

BPD_SYSTEM_BUILD_GOAL := $(if $(filter simulator,$(BPD_SYSTEM_SIM)),bpd-system-build-sim,bpd-system-build-verilator)

bpd-system-test: bpd-system-selftest $(BPD_SYSTEM_BUILD_GOAL)
	$(call checked,bpd system test,$(BPD_SYSTEM_BUILD)/test.log,\
	  $(BPD_SYSTEM_SIM_BINARY) --list $(BPD_SYSTEM_LIST) --jobs $(BPD_SYSTEM_JOBS) \
	    --logs $(BPD_SYSTEM_BUILD)/logs $(BPD_SYSTEM_ARGS))
	@grep -E '^(PASS|FAIL|NOT CHECKED|bpd system:)' $(BPD_SYSTEM_BUILD)/test.log

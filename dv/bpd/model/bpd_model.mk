BPD_MODEL_DIR := build/bpd_model
BPD_MODEL_CXX ?= g++
BPD_MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra
BPD_MODEL_SRCS := dv/bpd/model/sar_bpd_model.cc dv/bpd/check/sar_bpd_graph.cc \
  dv/bpd/sampler/sar_bpd_sampler.cc
BPD_MODEL_TEST := $(BPD_MODEL_DIR)/test_bpd_model

# the build sits inside the check so that a compile error also gives a result line
BPD_MODEL_BUILD = mkdir -p $(BPD_MODEL_DIR) && \
  $(BPD_MODEL_CXX) $(BPD_MODEL_CXXFLAGS) -Idv/bpd/model -o $(BPD_MODEL_TEST) \
    dv/bpd/model/test_bpd_model.cc $(BPD_MODEL_SRCS)

.PHONY: bpd-model-check

bpd-model-check:
	$(call checked,bpd model self-test,$(BPD_MODEL_DIR)/test.log,$(BPD_MODEL_BUILD) && $(BPD_MODEL_TEST))

MODEL_DIR := build/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra
MODEL_SRCS := dv/model/sar_model.cc dv/sampler/sar_sampler.cc
MODEL_HDRS := dv/model/sar_model.h dv/sampler/sar_sampler.h

.PHONY: model-test

$(MODEL_DIR)/test_model: dv/model/test_model.cc $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -Idv/model -Idv/sampler -o $@ dv/model/test_model.cc $(MODEL_SRCS)

model-test: $(MODEL_DIR)/test_model
	$(MODEL_DIR)/test_model

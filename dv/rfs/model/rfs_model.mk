RFS_MODEL_DIR := build/rfs_model
RFS_MODEL_CXX ?= g++
RFS_MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra
RFS_MODEL_SRCS := dv/rfs/model/sar_rfs_model.cc dv/rfs/model/sar_rfs_progen.cc
RFS_MODEL_TEST := $(RFS_MODEL_DIR)/test_rfs_model

# the build sits inside the check so that a compile error also gives a result line
RFS_MODEL_BUILD = mkdir -p $(RFS_MODEL_DIR) && \
  $(RFS_MODEL_CXX) $(RFS_MODEL_CXXFLAGS) -Idv/rfs/model -o $(RFS_MODEL_TEST) \
    dv/rfs/model/test_rfs_model.cc $(RFS_MODEL_SRCS)

.PHONY: rfs-model-check

rfs-model-check:
	$(call checked,rfs model self-test,$(RFS_MODEL_DIR)/test.log,$(RFS_MODEL_BUILD) && $(RFS_MODEL_TEST))

#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "../model/sar_rfs_model.h"

namespace rfs_top {

// one cycle is settle() with clk low and the cycle's inputs, then clock()
class Dut {
 public:
  virtual ~Dut() = default;
  virtual rfs::Outputs settle(const rfs::Inputs& in) = 0;
  virtual void clock() = 0;
  virtual void finish() {}
  virtual bool errored() const { return false; }
  virtual const char* name() const = 0;
};

std::unique_ptr<Dut> make_dut(const std::vector<std::string>& plusargs, uint64_t seed);

}  // namespace rfs_top

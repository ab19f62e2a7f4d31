#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "../model/sar_bpd_model.h"

namespace bpd_top {

struct Inputs {
  bool rst_n = false;
  bool s_valid = false;
  bpd::Beat s_data{};
  bool m_ready = false;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
};

struct Outputs {
  bool s_ready = false;
  bool m_valid = false;
  bpd::Words m_data{};
  bool m_last = false;
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
  bool irq = false;
};

// facts only the testbench knows, handed to the cover module for the cycle they hold in
enum CoverFlag : uint32_t {
  kFlagRingFull = 1u << 0,
  kFlagQueueFull = 1u << 1,
  kFlagStartWrite = 1u << 2,
  kFlagCarry = 1u << 3,
  kFlagStartBefore = 1u << 4,
  kFlagStartAfter = 1u << 5,
  kFlagQueueFive = 1u << 6,
};

// one cycle is settle() with clk low and the cycle's inputs, then clock()
class Dut {
 public:
  virtual ~Dut() = default;
  virtual Outputs settle(const Inputs& in) = 0;
  virtual void clock() = 0;
  virtual void flag(uint32_t) {}
  virtual void finish() {}
  virtual bool errored() const { return false; }
  virtual const char* name() const = 0;
};

std::unique_ptr<Dut> make_dut(int check_type, const std::vector<std::string>& plusargs,
                              uint64_t seed);

}  // namespace bpd_top

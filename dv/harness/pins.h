#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <string>
#include <vector>

namespace top {

struct Pins {
  // driven by the bench
  bool rst_n = false;
  bool s_tvalid = false;
  std::array<uint32_t, 4> s_tdata{};
  bool m_tready = false;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
  uint32_t pprot = 0;

  // driven by the design
  bool s_tready = false;
  bool m_tvalid = false;
  std::array<uint32_t, 8> m_tdata{};
  bool m_tlast = false;
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
};

// one clock cycle is settle() with clk low, then clock()
class Dut {
 public:
  virtual ~Dut() = default;
  virtual void settle(Pins& pins) = 0;
  virtual void clock() = 0;
  virtual void finish() {}
  virtual bool errored() const { return false; }
  virtual const char* name() const = 0;
};

std::unique_ptr<Dut> make_dut(const std::vector<std::string>& plusargs, uint64_t seed);

}  // namespace top

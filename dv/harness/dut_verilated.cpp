#include <memory>
#include <string>
#include <vector>

#include "../common/verilated_top.h"
#include "Vsar_ufd.h"
#include "pins.h"

namespace top {

class VerilatedDut : public Dut {
 public:
  VerilatedDut(const std::vector<std::string>& plusargs, uint64_t seed)
      : top_(plusargs, seed, "SAR_COVERAGE_DIR") {}

  void settle(Pins& pins) override {
    Vsar_ufd& m = top_.pins();
    m.clk = 0;
    m.rst_n = pins.rst_n;
    m.s_axis_tvalid = pins.s_tvalid;
    for (int i = 0; i < 4; ++i) m.s_axis_tdata[i] = pins.s_tdata[i];
    m.m_axis_tready = pins.m_tready;
    m.psel = pins.psel;
    m.penable = pins.penable;
    m.pwrite = pins.pwrite;
    m.paddr = pins.paddr;
    m.pwdata = pins.pwdata;
    m.pstrb = pins.pstrb;
    m.pprot = pins.pprot;
    m.eval();

    pins.s_tready = m.s_axis_tready;
    pins.m_tvalid = m.m_axis_tvalid;
    for (int i = 0; i < 8; ++i) pins.m_tdata[i] = m.m_axis_tdata[i];
    pins.m_tlast = m.m_axis_tlast;
    pins.prdata = m.prdata;
    pins.pready = m.pready;
    pins.pslverr = m.pslverr;
  }

  void clock() override { top_.clock(); }

  void finish() override { top_.finish(); }

  const char* name() const override { return "sar_ufd"; }

  bool errored() const override { return top_.errored(); }

 private:
  sar_cases::VerilatedTop<Vsar_ufd> top_;
};

std::unique_ptr<Dut> make_dut(const std::vector<std::string>& plusargs, uint64_t seed) {
  return std::make_unique<VerilatedDut>(plusargs, seed);
}

}  // namespace top

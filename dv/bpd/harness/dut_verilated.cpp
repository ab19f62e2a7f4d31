#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "../../common/verilated_top.h"
#include "Vsar_bpd.h"
#include "Vsar_bpd__Dpi.h"
#include "dut.h"

namespace {

uint32_t g_cover_flags = 0;

}  // namespace

// called by the cover module on every rising edge
int sar_bpd_cover_flags() { return static_cast<int>(g_cover_flags); }

namespace bpd_top {

class VerilatedDut : public Dut {
 public:
  VerilatedDut(const std::vector<std::string>& plusargs, uint64_t seed)
      : top_(plusargs, seed, "BPD_COVERAGE_DIR") {}

  Outputs settle(const Inputs& in) override {
    Vsar_bpd& m = top_.pins();
    m.clk = 0;
    m.rst_n = in.rst_n;
    m.s_axis_tvalid = in.s_valid;
    for (int k = 0; k < 4; ++k) m.s_axis_tdata[k] = in.s_data[k];
    m.m_axis_tready = in.m_ready;
    m.psel = in.psel;
    m.penable = in.penable;
    m.pwrite = in.pwrite;
    m.paddr = in.paddr;
    m.pwdata = in.pwdata;
    m.pstrb = in.pstrb;
    m.pprot = in.pprot;
    m.eval();

    Outputs out;
    out.s_ready = m.s_axis_tready;
    out.m_valid = m.m_axis_tvalid;
    for (int k = 0; k < 8; ++k) out.m_data[k] = m.m_axis_tdata[k];
    out.m_last = m.m_axis_tlast;
    out.prdata = m.prdata;
    out.pready = m.pready;
    out.pslverr = m.pslverr;
    out.irq = m.irq;
    return out;
  }

  void clock() override {
    top_.clock();
    g_cover_flags = 0;
  }

  void flag(uint32_t bits) override { g_cover_flags |= bits; }

  void finish() override { top_.finish(); }

  bool errored() const override { return top_.errored(); }

  const char* name() const override { return "sar_bpd"; }

 private:
  sar_cases::VerilatedTop<Vsar_bpd> top_;
};

std::unique_ptr<Dut> make_dut(int check_type, const std::vector<std::string>& plusargs,
                              uint64_t seed) {
  if (check_type != BPD_CHECK_TYPE) {
    throw std::runtime_error("this binary is built for check type " +
                             std::to_string(BPD_CHECK_TYPE));
  }
  return std::make_unique<VerilatedDut>(plusargs, seed);
}

}  // namespace bpd_top

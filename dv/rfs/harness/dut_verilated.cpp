#include <memory>
#include <string>
#include <vector>

#include "../../common/verilated_top.h"
#include "Vsar_rfs.h"
#include "dut.h"

namespace rfs_top {

class VerilatedDut : public Dut {
 public:
  VerilatedDut(const std::vector<std::string>& plusargs, uint64_t seed)
      : top_(plusargs, seed, "RFS_COVERAGE_DIR") {}

  rfs::Outputs settle(const rfs::Inputs& in) override {
    Vsar_rfs& m = top_.pins();
    m.clk = 0;
    m.rst_n = in.rst_n;
    m.s_iq_tvalid = in.iq_valid;
    m.s_iq_tdata = in.iq_data;
    m.m_syn_x_tready = in.syn_ready[0];
    m.m_syn_z_tready = in.syn_ready[1];
    m.s_rec_x_tvalid = in.rec_valid[0];
    m.s_rec_z_tvalid = in.rec_valid[1];
    for (int k = 0; k < 8; ++k) {
      m.s_rec_x_tdata[k] = in.rec_data[0][k];
      m.s_rec_z_tdata[k] = in.rec_data[1][k];
    }
    m.s_rec_x_tlast = in.rec_last[0];
    m.s_rec_z_tlast = in.rec_last[1];
    m.trig_in = in.trig_in;
    m.psel = in.psel;
    m.penable = in.penable;
    m.pwrite = in.pwrite;
    m.paddr = in.paddr;
    m.pwdata = in.pwdata;
    m.pstrb = in.pstrb;
    m.pprot = in.pprot;
    m.eval();

    rfs::Outputs out;
    out.iq_ready = m.s_iq_tready;
    out.rec_ready[0] = m.s_rec_x_tready;
    out.rec_ready[1] = m.s_rec_z_tready;
    out.syn_valid[0] = m.m_syn_x_tvalid;
    out.syn_valid[1] = m.m_syn_z_tvalid;
    for (int k = 0; k < 4; ++k) {
      out.syn_data[0][k] = m.m_syn_x_tdata[k];
      out.syn_data[1][k] = m.m_syn_z_tdata[k];
    }
    out.ev_valid = m.ev_valid;
    for (int p = 0; p < 16; ++p) {
      out.ev_mask[p] = m.ev_mask[p];
      out.ev_code[p] = static_cast<uint8_t>(m.ev_code[p / 4] >> (8 * (p % 4)));
    }
    out.irq = m.irq;
    out.pready = m.pready;
    out.pslverr = m.pslverr;
    out.prdata = m.prdata;
    out.prdata_mask = 0xFFFFFFFFu;
    return out;
  }

  void clock() override { top_.clock(); }

  void finish() override { top_.finish(); }

  bool errored() const override { return top_.errored(); }

  const char* name() const override { return "sar_rfs"; }

 private:
  sar_cases::VerilatedTop<Vsar_rfs> top_;
};

std::unique_ptr<Dut> make_dut(const std::vector<std::string>& plusargs, uint64_t seed) {
  return std::make_unique<VerilatedDut>(plusargs, seed);
}

}  // namespace rfs_top

#include <unistd.h>

#include <cstdlib>
#include <memory>
#include <string>

#include "Vsar_ufd.h"
#include "pins.h"
#include "verilated.h"

namespace top {

class VerilatedDut : public Dut {
 public:
  VerilatedDut(const std::vector<std::string>& plusargs, uint64_t seed) {
    context_ = std::make_unique<VerilatedContext>();
    std::vector<const char*> argv{"sim"};
    for (const auto& arg : plusargs) argv.push_back(arg.c_str());
    context_->commandArgs(static_cast<int>(argv.size()), argv.data());
    context_->randSeed(static_cast<int>(seed & 0x7fffffff));
    context_->fatalOnError(false);
    model_ = std::make_unique<Vsar_ufd>(context_.get(), "top");
    model_->clk = 0;
  }

  ~VerilatedDut() override { finish(); }

  void settle(Pins& pins) override {
    Vsar_ufd& m = *model_;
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

  void clock() override {
    model_->clk = 1;
    model_->eval();
    context_->timeInc(1);
    model_->clk = 0;
    model_->eval();
    context_->timeInc(1);
  }

  void finish() override {
    if (model_ && !finished_) {
      model_->final();
      finished_ = true;
#if VM_COVERAGE
      // every test process writes its own file, merged afterwards
      const char* dir = std::getenv("SAR_COVERAGE_DIR");
      std::string path =
          std::string(dir ? dir : ".") + "/coverage_" + std::to_string(getpid()) + ".dat";
      context_->coveragep()->write(path.c_str());
#endif
    }
  }

  const char* name() const override { return "sar_ufd"; }

  bool errored() const override { return context_->gotFinish() || context_->gotError(); }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vsar_ufd> model_;
  bool finished_ = false;
};

std::unique_ptr<Dut> make_dut(const std::vector<std::string>& plusargs, uint64_t seed) {
  return std::make_unique<VerilatedDut>(plusargs, seed);
}

}  // namespace top

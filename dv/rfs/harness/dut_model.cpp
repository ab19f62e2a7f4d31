#include "dut.h"

namespace rfs_top {

// the dry build plays a second copy of the reference model in place of the design
class ModelDut : public Dut {
 public:
  rfs::Outputs settle(const rfs::Inputs& in) override {
    if (!stepped_) {
      out_ = model_.step(in);
      stepped_ = true;
    }
    return out_;
  }

  void clock() override { stepped_ = false; }

  const char* name() const override { return "model"; }

 private:
  rfs::Model model_;
  rfs::Outputs out_;
  bool stepped_ = false;
};

std::unique_ptr<Dut> make_dut(const std::vector<std::string>&, uint64_t) {
  return std::make_unique<ModelDut>();
}

}  // namespace rfs_top

#pragma once

#include <unistd.h>

#include <cstdint>
#include <cstdlib>
#include <memory>
#include <string>
#include <vector>

#include "verilated.h"

namespace sar_cases {

// a Verilated top level in its own context, clocked on clk
template <typename Top>
class VerilatedTop {
 public:
  VerilatedTop(const std::vector<std::string>& plusargs, uint64_t seed, const char* coverage_env)
      : coverage_env_(coverage_env) {
    context_ = std::make_unique<VerilatedContext>();
    std::vector<const char*> argv{"sim"};
    for (const auto& arg : plusargs) argv.push_back(arg.c_str());
    context_->commandArgs(static_cast<int>(argv.size()), argv.data());
    context_->randSeed(static_cast<int>(seed & 0x7fffffff));
    context_->fatalOnError(false);
    top_ = std::make_unique<Top>(context_.get(), "top");
    top_->clk = 0;
  }

  ~VerilatedTop() { finish(); }

  Top& pins() { return *top_; }

  void clock() {
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
  }

  void finish() {
    if (top_ && !finished_) {
      top_->final();
      finished_ = true;
#if VM_COVERAGE
      // every case process writes its own file, merged afterwards
      const char* dir = std::getenv(coverage_env_);
      std::string path =
          std::string(dir ? dir : ".") + "/coverage_" + std::to_string(getpid()) + ".dat";
      context_->coveragep()->write(path.c_str());
#endif
    }
  }

  bool errored() const { return context_->gotFinish() || context_->gotError(); }

 private:
  const char* coverage_env_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Top> top_;
  bool finished_ = false;
};

}  // namespace sar_cases

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "../common/case_runner.h"
#include "../model/sar_model.h"
#include "../sampler/sar_sampler.h"
#include "drivers.h"
#include "monitor.h"
#include "pins.h"
#include "scoreboard.h"

namespace top {

using Failure = sar_cases::Failure;
using Case = sar_cases::Case;

class Bench {
 public:
  explicit Bench(const Case& c);
  ~Bench();

  // clocking
  void step();
  void run(uint64_t cycles);
  void run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  void reset(int cycles = 8);
  uint64_t now() const { return cycle_; }

  // registers, blocking
  uint32_t read(uint32_t addr, bool* error = nullptr);
  void write(uint32_t addr, uint32_t data, uint32_t strb = 0xF, bool* error = nullptr);
  void expect_read(uint32_t addr, uint32_t value, const std::string& what);
  void check_registers(const std::string& when);

  // traffic
  void traffic_from_params();
  void push_run(const sar::RunStimulus& run) { source.push(run.beats); }
  void drain(uint64_t limit = 0);
  bool quiet() const;

  void fail(const std::string& text);
  bool finish();
  void figure(const std::string& name, const std::string& measured, const std::string& target,
              bool pass);

  const Case& test;
  sar::Rng rng;
  Pins pins;
  std::unique_ptr<Dut> dut;
  CorrMonitor monitor;
  sar::StreamModel model;
  Scoreboard board;
  StreamSource source;
  StreamSink sink;
  ApbMaster apb;

  uint64_t watchdog_limit = 100000;
  uint64_t cycle_limit = 50000000;
  uint64_t record_cycles_idle = 0;
  uint64_t records_taken = 0;
  uint64_t last_record_cycle = 0;
  bool in_reset = false;

 private:
  uint64_t cycle_ = 0;
  int reset_left_ = 0;
  int reset_low_ = 0;
  bool prev_m_hold_ = false;
  std::array<uint32_t, 8> prev_m_data_{};
  bool prev_m_last_ = false;
  bool power_up_ = true;
  int figures_missed_ = 0;
};

using TestBody = std::function<void(Bench&)>;
std::map<std::string, TestBody>& test_registry();

struct Register {
  Register(const std::string& name, TestBody body) { test_registry()[name] = std::move(body); }
};

}  // namespace top

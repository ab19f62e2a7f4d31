#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "../model/sar_model.h"
#include "monitor.h"

namespace top {

// register offsets
enum Reg : uint32_t {
  kRegId = 0x000,
  kRegCtrl = 0x004,
  kRegStatus = 0x008,
  kRegBudget = 0x00C,
  kRegWeights = 0x010,
  kRegActiveWeights = 0x014,
  kRegLatLast = 0x018,
  kRegLatMax = 0x01C,
  kRegCntRecords = 0x020,
  kRegCntFailBudget = 0x024,
  kRegCntFailDefect = 0x028,
  kRegCntFailEdge = 0x02C,
  kRegCntFailPeel = 0x030,
  kRegCntFailSeq = 0x034,
  kRegCntDropped = 0x038,
  kRegCntSeqErr = 0x03C,
  kRegHist = 0x040,
  kRegEnd = 0x080,
};

constexpr uint32_t kIdValue = 0x53554644;
constexpr uint32_t kWeightsReset = 0x88888888;
constexpr uint32_t kBudgetReset = 7000;
constexpr uint32_t kBudgetMin = 32;
constexpr uint32_t kLatencyMax = 65535;

sar::Weights unpack_weights(uint32_t value);
uint32_t byte_merge(uint32_t old_value, uint32_t data, uint32_t strb);

// measurement bits of every run the slave took, kept until the run's last record
struct Run {
  std::vector<sar::Checks> meas;
  std::vector<uint64_t> taken;
  bool carry_valid = false;
  sar::Checks carry;
};

class RunLog {
 public:
  void reset();
  void on_beat(const sar::Beat& beat, uint64_t cycle);
  Run* front() { return runs_.empty() ? nullptr : &runs_.front(); }
  void pop() {
    if (!runs_.empty()) runs_.pop_front();
  }
  size_t size() const { return runs_.size(); }

 private:
  std::deque<Run> runs_;
  bool open_ = false;
};

// expected register state, with the harness's own counts
struct CsrExpect {
  uint32_t hist_shift = 0;
  uint32_t budget = kBudgetReset;
  bool budget_pending = false;
  uint32_t weights = kWeightsReset;
  bool weights_pending = false;
  uint32_t active_weights = kWeightsReset;
  uint32_t active_budget = kBudgetReset;
  int generation = 0;
  uint64_t lat_last = 0;
  uint64_t lat_max = 0;
  std::array<uint64_t, 16> hist{};
  uint64_t records = 0;
  std::array<uint64_t, 8> fails{};
  uint64_t dropped_base = 0;
  uint64_t seq_base = 0;
};

class Scoreboard {
 public:
  Scoreboard(sar::StreamModel& model, CorrMonitor& monitor) : model_(model), monitor_(monitor) {}

  void reset(uint64_t cycle);
  void on_open(uint64_t cycle);
  void on_beat(const sar::Beat& beat, uint64_t cycle);
  bool on_apb(bool write, uint32_t addr, uint32_t data, uint32_t strb, uint32_t rdata, bool error,
              uint64_t cycle);
  void on_record(const std::array<uint32_t, 8>& words, bool tlast, uint64_t cycle);
  void end_cycle(uint64_t cycle);
  void finish();

  // expected value of a register while the block is quiet
  bool expected_read(uint32_t addr, uint32_t* value) const;
  uint32_t expected_status_idle() const;

  const CsrExpect& csr() const { return csr_; }
  const std::vector<uint64_t>& latencies() const { return latencies_; }
  void note(const std::string& text);

  std::vector<std::string> errors;
  bool trace = false;
  uint64_t records = 0;
  uint64_t failed_records = 0;
  std::array<uint64_t, 8> causes{};
  uint64_t windows_checked = 0;
  uint64_t edges_checked = 0;
  uint64_t beats = 0;

 private:
  bool window_input(const sar::Record& rec, const Run& run, sar::WindowIn* in) const;
  void check_window(const sar::Record& rec, const CommitGroup& group, Run& run,
                    const sar::Checks* dut_carry, uint64_t cycle);
  void check_edge_store(const sar::Record& rec, const Run& run, uint64_t cycle);
  void error(uint64_t cycle, const std::string& text);
  static bool mapped(uint32_t addr) { return (addr & 0xFFC) < kRegEnd; }
  static bool writable(uint32_t addr) {
    uint32_t a = addr & 0xFFC;
    return a == kRegCtrl || a == kRegBudget || a == kRegWeights;
  }

  sar::StreamModel& model_;
  CorrMonitor& monitor_;
  RunLog runs_;
  CsrExpect csr_;
  std::deque<int> open_generations_;
  std::array<uint32_t, 16> tables_{};
  std::vector<uint32_t> written_;
  std::vector<uint64_t> latencies_;
  bool clear_pending_ = false;
};

}  // namespace top

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <string>
#include <utility>
#include <vector>

#include "../../common/case_runner.h"
#include "../model/sar_bpd_model.h"
#include "dut.h"

#ifndef BPD_CHECK_TYPE
#define BPD_CHECK_TYPE 0
#endif

namespace bpd_top {

using Failure = sar_cases::Failure;
using Case = sar_cases::Case;
using bpd::Mask;
using bpd::Row;

constexpr int kCheckType = BPD_CHECK_TYPE;

// register map
constexpr uint16_t kRegId = 0x000;
constexpr uint16_t kRegCtrl = 0x004;
constexpr uint16_t kRegStatus = 0x008;
constexpr uint16_t kRegBudget = 0x00C;
constexpr uint16_t kRegPrior = 0x010;
constexpr uint16_t kRegAlpha = 0x014;
constexpr uint16_t kRegStrength0 = 0x018;
constexpr uint16_t kRegIter = 0x01C;
constexpr uint16_t kRegTable = 0x020;
constexpr uint16_t kRegCntWindows = 0x030;
constexpr uint16_t kRegCntConverged = 0x034;
constexpr uint16_t kRegCntFailed = 0x038;
constexpr uint16_t kRegCntBudget = 0x03C;
constexpr uint16_t kRegCntSeqErr = 0x040;
constexpr uint16_t kRegCntBeats = 0x044;
constexpr uint16_t kRegLatLast = 0x048;
constexpr uint16_t kRegLatMax = 0x04C;
constexpr uint16_t kRegIrqStatus = 0x050;
constexpr uint16_t kRegIrqEnable = 0x054;
constexpr uint16_t kRegHistIter = 0x080;
constexpr uint16_t kRegHistLat = 0x0C0;
constexpr uint16_t kRegObsMask = 0x100;
constexpr uint16_t kObsStride = 0x20;
constexpr int kObsWords = 5;

constexpr uint32_t kIdValue = 0x53425044;
constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kCtrlClear = 1u << 1;
constexpr int kCtrlLatShift = 8;
constexpr int kCtrlIterShift = 12;
constexpr uint32_t kIrqRecord = 1u << 0;
constexpr uint32_t kIrqFailed = 1u << 1;
constexpr uint32_t kIrqBudget = 1u << 2;
constexpr uint32_t kIrqSeq = 1u << 3;
constexpr uint32_t kStatusResync = 1u << 0;
constexpr uint32_t kStatusRun = 1u << 1;
constexpr uint32_t kStatusBusy = 1u << 2;
constexpr uint32_t kStatusRecord = 1u << 3;
constexpr uint32_t kStatusPending = 1u << 4;

constexpr int kCauseConverged = 0;
constexpr int kCauseLegs = 1;
constexpr int kCauseBudget = 2;
constexpr int kCauseSequence = 3;
constexpr int kFinalFlagBit = 84;

// the register map as software sees it, kept apart from the model
bool mapped(uint16_t addr);
bool writable(uint16_t addr);
std::vector<uint16_t> all_registers();

class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed * 0x9E3779B97F4A7C15ull + 0x2545F4914F6CDD1Dull) {}
  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  uint64_t below(uint64_t n) { return n ? next() % n : 0; }
  int64_t range(int64_t lo, int64_t hi) { return lo + static_cast<int64_t>(below(hi - lo + 1)); }
  bool chance(double p) { return (next() >> 11) * (1.0 / 9007199254740992.0) < p; }

 private:
  uint64_t state_;
};

// code geometry of the specification, written apart from the model
int qubit_on_edge(int type, int edge, int check);
std::array<int, 3> checks_of_qubit(int type, int qubit);

// runs built as detection events, turned into measurement rows for the beats
struct Run {
  std::vector<Row> events;
  void data_error(int type, int qubit, int round);
  void meas_error(int check, int round);
  std::vector<Row> rows() const;
};

bpd::Beat pack_beat(uint32_t index, const Row& bits, bool final_round, uint32_t noise = 0);
uint32_t beat_index(const bpd::Beat& beat);
bool beat_final(const bpd::Beat& beat);
Row beat_bits(const bpd::Beat& beat);

struct ApbAccess {
  bool write = false;
  uint16_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  uint64_t at = 0;        // earliest cycle of the setup phase
  bool in_reset = false;  // may start its setup while rst_n is low
  std::function<void(uint32_t rdata, bool error, uint64_t cycle)> done;
};

class ApbMaster {
 public:
  void push(const ApbAccess& access) { queue_.push_back(access); }
  bool idle() const { return queue_.empty() && phase_ == kIdle; }
  void drive(Inputs& in, uint64_t now);
  void observe(const Inputs& in, const Outputs& out, uint64_t now);
  void abandon(uint64_t release);
  uint64_t longest_wait = 0;

 private:
  enum Phase { kIdle, kSetup, kAccess };
  std::deque<ApbAccess> queue_;
  ApbAccess current_;
  Phase phase_ = kIdle;
  uint64_t access_start_ = 0;
};

// rounds in order, each offered from its own cycle on, with random gaps between beats
class BeatSource {
 public:
  struct Item {
    uint64_t at;
    bpd::Beat data;
  };
  void push(uint64_t at, const bpd::Beat& beat) { queue_.push_back({at, beat}); }
  bool idle() const { return queue_.empty(); }
  size_t queued() const { return queue_.size(); }
  void clear() {
    queue_.clear();
    offered_ = false;
    gap_left_ = 0;
  }
  void set_gaps(double chance, int longest) {
    gap_chance_ = chance;
    gap_longest_ = longest;
  }
  void drive(Inputs& in, uint64_t now, Rng& rng);
  bool observe(const Inputs& in, const Outputs& out);

 private:
  std::deque<Item> queue_;
  double gap_chance_ = 0;
  int gap_longest_ = 1;
  uint64_t gap_left_ = 0;
  bool offered_ = false;
};

// record sink, ready by chance, in stalls, or held low until a cycle or while asked
class RecordSink {
 public:
  void set_ready_chance(double chance) { chance_ = chance; }
  void set_stalls(double chance, int longest) {
    stall_chance_ = chance;
    stall_longest_ = longest;
  }
  void hold(bool on) { held_ = on; }
  void hold_until(uint64_t cycle) { hold_until_ = cycle; }
  void drive(Inputs& in, uint64_t now, Rng& rng);
  uint64_t low_cycles = 0;

 private:
  double chance_ = 1.0;
  double stall_chance_ = 0;
  int stall_longest_ = 1;
  uint64_t stall_left_ = 0;
  uint64_t hold_until_ = 0;
  bool held_ = false;
};

// one record as it was taken at the pins
struct Taken {
  uint64_t cycle = 0;
  uint64_t valid_from = 0;
  bpd::Record record;
  bpd::Expected expected;
  uint64_t start = 0;  // start cycle of a window, 0 for a closing record
  uint64_t beat = 0;   // cycle of the beat that completed the window
  bool closing = false;
  int global_iteration = -1;
  bpd::Params params;
  bool carry = false;
};

// rounds the testbench saw accepted into a run, for the independent check
struct RunLog {
  std::vector<Row> rows;
  std::vector<uint64_t> cycles;
  Row carry;
  int next_window = 0;
};

class Bench {
 public:
  explicit Bench(const Case& c);
  ~Bench();

  void step();
  void run(uint64_t cycles);
  void run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  void reset(int cycles);
  uint64_t now() const { return cycle_; }

  // APB
  uint32_t read(uint16_t addr, bool* error = nullptr);
  void write(uint16_t addr, uint32_t data, uint8_t strb = 0xF, bool* error = nullptr);
  void write_ok(uint16_t addr, uint32_t data, const std::string& what);
  void queue_write(uint64_t at, uint16_t addr, uint32_t data,
                   std::function<void(uint64_t cycle)> done = nullptr);
  void set_params(const bpd::Params& params);
  void set_ctrl(uint32_t value) { write_ok(kRegCtrl, value, "CTRL"); }

  // rounds
  void round(uint64_t at, uint32_t index, const Row& bits, bool final_round);
  uint64_t send(const std::vector<Row>& rows, uint32_t first, bool final_run, uint64_t at,
                uint64_t period);
  void drain(uint64_t limit, const std::string& what);
  bool quiet() const;
  const std::optional<bpd::Expected>& next() {
    expected_refresh();
    return expected_;
  }
  uint32_t peek(uint16_t addr) const {
    bool error = false;
    return model.apb_read(cycle_, addr, &error);
  }

  // checks
  void check_registers(const std::string& when);
  void check_counters(const std::string& when);
  void expect(bool ok, const std::string& text);
  void target(const std::string& name, double measured, double limit, bool at_least = false);
  void note(const std::string& text);
  bool finish();

  const Case& test;
  Rng rng;
  std::unique_ptr<Dut> dut;
  bpd::Model model;
  ApbMaster apb;
  BeatSource source;
  RecordSink sink;
  std::vector<Taken> taken;
  std::vector<uint64_t> beat_cycles;
  uint64_t cycle_limit = 2000000;
  uint64_t ready_low = 0;  // cycles with s_axis_tready low outside reset
  uint64_t beats_offered = 0;
  bool in_reset = false;
  std::vector<std::string> errors;

  // completed writes, sequence errors as the testbench counts them, and counter clears
  std::vector<uint64_t> write_cycles;
  std::vector<uint64_t> sequence_errors;
  std::vector<std::pair<uint64_t, uint32_t>> ctrl_log;
  uint64_t counted_from = 0;

 private:
  void compare(const Inputs& in, const Outputs& seen);
  void expected_refresh();
  void on_beat(const bpd::Beat& beat);
  void on_record(const Outputs& seen);
  void check_record(Taken& t);
  std::string describe(const bpd::Record& r) const;

  uint64_t cycle_ = 0;
  int reset_left_ = 0;
  bool power_up_ = true;
  bool trace_ = false;
  bool independent_ = true;
  bool stop_on_assert_ = true;

  // scoreboard state
  std::optional<bpd::Expected> expected_;
  bool stale_ = true;
  bool was_valid_ = false;
  bool want_irq_ = false;
  uint32_t irq_enable_ = 0;
  uint64_t last_transfer_ = 0;
  uint64_t valid_from_ = 0;
  Inputs last_in_;
  Outputs last_out_;
  std::vector<std::pair<uint64_t, bpd::Params>> shadow_log_;

  // the testbench's own view of the runs
  enum Ingest { kResync, kOpen, kBetween };
  Ingest ingest_ = kResync;
  uint32_t last_index_ = 0;
  std::deque<RunLog> runs_;
  std::optional<Taken> previous_;
};

using TestBody = std::function<void(Bench&)>;
std::map<std::string, TestBody>& test_registry();

struct Register {
  Register(const std::string& name, TestBody body) { test_registry()[name] = std::move(body); }
};

}  // namespace bpd_top

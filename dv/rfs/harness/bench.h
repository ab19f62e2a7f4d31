#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "../../common/case_runner.h"
#include "../model/sar_rfs_isa.h"
#include "../model/sar_rfs_map.h"
#include "../model/sar_rfs_model.h"
#include "dut.h"

namespace rfs_top {

using Failure = sar_cases::Failure;
using Case = sar_cases::Case;
using namespace rfs::regs;

constexpr int kPorts = 16;
constexpr int kQubits = 337;
constexpr int kDataQubits = 169;
constexpr int kChecks = 84;
constexpr int kXBase = 169;
constexpr int kZBase = 253;
constexpr int kLead = 4;
constexpr int kHorizon = 16384;
constexpr int kResultLatency = 6;
constexpr int kFrameLatency = 2;
constexpr int kPortDepth = 8;
constexpr int kPendingDepth = 4;
constexpr int kRoundQueueDepth = 16;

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

// 337-bit sets for groups, masks and frames
using QubitSet = std::array<uint64_t, 6>;
inline void set_bit(QubitSet& s, int q, bool v = true) {
  if (v) {
    s[q / 64] |= 1ull << (q % 64);
  } else {
    s[q / 64] &= ~(1ull << (q % 64));
  }
}
inline bool get_bit(const QubitSet& s, int q) { return (s[q / 64] >> (q % 64)) & 1; }

struct Record {
  QubitSet flips{};  // bits 0 to 168, decoder numbering
  bool failed = false;
  int rounds = 0;
  bool last = false;
  void pack(uint32_t* words) const;
};

struct Beat {
  uint64_t at = 0;  // earliest cycle to offer it
  uint16_t qubit = 0;
  int16_t i = 0;
  int16_t q = 0;
  uint16_t reserved = 0;
  uint64_t data() const;
};

struct TakenBeat {
  uint64_t cycle;
  uint64_t data;
};

struct RoundBeat {
  uint64_t valid_from;  // first cycle the beat was on the master
  uint64_t cycle;       // cycle taken
  uint32_t words[4];
  bool bit(int c) const { return (words[c / 32] >> (c % 32)) & 1; }
  bool final_round() const { return (words[2] >> 20) & 1; }
  uint32_t index() const { return words[3]; }
};

struct EventSeen {
  uint64_t cycle;
  int port;
  uint32_t mask;
  uint8_t code;
};

struct ApbAccess {
  bool write = false;
  uint16_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  uint64_t at = 0;  // earliest cycle of the setup phase
  std::function<void(uint32_t rdata, bool error, uint64_t cycle)> done;
};

class ApbMaster {
 public:
  void push(const ApbAccess& access) { queue_.push_back(access); }
  bool idle() const { return queue_.empty() && phase_ == kIdle; }
  void drive(rfs::Inputs& in, uint64_t now);
  void observe(const rfs::Inputs& in, const rfs::Outputs& out, uint64_t now);
  // accesses queued for the cycles after a reset stay
  void abandon(uint64_t release) {
    std::deque<ApbAccess> kept;
    for (const auto& access : queue_) {
      if (access.at >= release) kept.push_back(access);
    }
    queue_.swap(kept);
    phase_ = kIdle;
  }
  uint64_t longest_wait = 0;

 private:
  enum Phase { kIdle, kSetup, kAccess };
  std::deque<ApbAccess> queue_;
  ApbAccess current_;
  Phase phase_ = kIdle;
  uint64_t access_start_ = 0;
};

class IqSource {
 public:
  void push(const Beat& beat) { queue_.push_back(beat); }
  bool idle() const { return queue_.empty(); }
  size_t queued() const { return queue_.size(); }
  void drive(rfs::Inputs& in, uint64_t now);
  bool observe(const rfs::Inputs& in, const rfs::Outputs& out, uint64_t now);
  void clear() { queue_.clear(); }
  std::vector<TakenBeat> taken;

 private:
  std::deque<Beat> queue_;
};

class RecordSource {
 public:
  struct Item {
    uint64_t at;
    uint32_t words[8];
    bool last;
  };
  void push(uint64_t at, const Record& record);
  bool idle() const { return queue_.empty(); }
  void drive(rfs::Inputs& in, int type, uint64_t now);
  bool observe(const rfs::Inputs& in, const rfs::Outputs& out, int type, uint64_t now);
  void clear() { queue_.clear(); }
  std::vector<uint64_t> taken;

 private:
  std::deque<Item> queue_;
};

// round master sink: ready by chance, held low until a cycle, or stalled for a count
class RoundSink {
 public:
  void set_ready_chance(double chance) { chance_ = chance; }
  void hold_until(uint64_t cycle) { hold_until_ = cycle; }
  void hold(bool on) { held_ = on; }
  void set_stalls(double chance, int longest) {
    stall_chance_ = chance;
    stall_longest_ = longest;
  }
  void drive(rfs::Inputs& in, int type, uint64_t now, Rng& rng);
  void observe(const rfs::Inputs& in, const rfs::Outputs& out, int type, uint64_t now);
  std::vector<RoundBeat> taken;
  uint64_t valid_from = 0;
  bool was_valid = false;
  uint64_t low_cycles = 0;

 private:
  double chance_ = 1.0;
  uint64_t hold_until_ = 0;
  bool held_ = false;
  double stall_chance_ = 0;
  int stall_longest_ = 1;
  uint64_t stall_left_ = 0;
};

// straight program text with labels resolved on the spot by the test
struct Program {
  uint16_t base = 0;
  std::vector<uint64_t> words;
  uint16_t here() const { return static_cast<uint16_t>(base + words.size()); }
  uint16_t add(uint64_t word) {
    words.push_back(word);
    return static_cast<uint16_t>(base + words.size() - 1);
  }
  void patch(uint16_t addr, uint64_t word) { words.at(addr - base) = word; }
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

  uint32_t read(uint16_t addr, bool* error = nullptr);
  void write(uint16_t addr, uint32_t data, uint8_t strb = 0xF, bool* error = nullptr);
  uint64_t write_at(uint16_t addr, uint32_t data, bool* error = nullptr);
  void write_ok(uint16_t addr, uint32_t data, const std::string& what);
  void write_fails(uint16_t addr, uint32_t data, const std::string& what, uint8_t strb = 0xF);
  void load(const Program& program);
  void load_word(uint16_t addr, uint64_t word);
  void set_table(int qubit, int16_t wi, int16_t wq, int32_t th);
  void set_group(int group, const QubitSet& bits);
  void set_ctrl(uint32_t stored);  // ARM and READOUT_EN
  uint64_t start(uint16_t entry = 0);
  uint64_t cycle_of(uint64_t time) const { return start_cycle + 1 + time; }
  uint64_t timer_at(uint64_t cycle) const { return cycle - start_cycle - 1; }
  void wait_stopped(uint64_t limit, const std::string& what);
  void expect_halt(int cause, const std::string& what);
  uint32_t status() { return read(kRegStatus); }
  void check_end(const std::string& when);

  void iq(uint64_t at, int qubit, int16_t i, int16_t q = 0) {
    Beat beat;
    beat.at = at;
    beat.qubit = static_cast<uint16_t>(qubit);
    beat.i = i;
    beat.q = q;
    iq_source.push(beat);
  }
  void record(int type, uint64_t at, const Record& r) { records[type].push(at, r); }
  void trig(uint64_t from, uint64_t to) { trig_windows.push_back({from, to}); }

  void expect(bool ok, const std::string& text);
  void expect_events(const std::vector<EventSeen>& want, size_t from = 0);
  void target(const std::string& name, double measured, double limit);
  void note(const std::string& text);
  bool finish();

  const Case& test;
  Rng rng;
  std::unique_ptr<Dut> dut;
  rfs::Model model;
  ApbMaster apb;
  IqSource iq_source;
  RecordSource records[2];
  RoundSink sinks[2];
  std::vector<std::pair<uint64_t, uint64_t>> trig_windows;
  std::vector<EventSeen> events;
  uint64_t start_cycle = 0;
  uint32_t ctrl_stored = 0;
  uint64_t cycle_limit = 2000000;
  uint64_t iq_ready_low = 0;
  bool in_reset = false;
  std::vector<std::string> errors;
  rfs::Inputs last_in;
  rfs::Outputs last_out;

 private:
  void compare(const rfs::Outputs& want, const rfs::Outputs& seen, const rfs::Inputs& in);
  uint64_t cycle_ = 0;
  int reset_left_ = 0;
  bool power_up_ = true;
  bool trace_ = false;
  bool stop_on_assert_ = true;  // stop_on_assert=0 runs on to the first pin mismatch
  int targets_missed_ = 0;
};

using TestBody = std::function<void(Bench&)>;
std::map<std::string, TestBody>& test_registry();

struct Register {
  Register(const std::string& name, TestBody body) { test_registry()[name] = std::move(body); }
};

}  // namespace rfs_top

// transaction-level reference model of the decoder
#pragma once

#include <array>
#include <bitset>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace sar {

constexpr int kChecks = 84;
constexpr int kQubits = 169;
constexpr int kWindowRounds = 26;
constexpr int kHalfRounds = 13;
constexpr int kEdgesPerRound = 337;
constexpr int kVertices = 2184;
constexpr int kBoundary = 2184;
constexpr int kClasses = 8;
constexpr int kDefectDepth = 512;
constexpr int kStoreDepth = 1024;
constexpr int kStackDepth = 546;

using Checks = std::bitset<kChecks>;
using Flips = std::bitset<kQubits>;
using Weights = std::array<uint8_t, kClasses>;

enum Cause : int { kNone = 0, kBudget = 1, kDefect = 2, kEdge = 3, kPeel = 4, kSequence = 5 };

// one 128-bit input beat
struct Beat {
  Checks meas;
  bool final_flag = false;
  uint32_t index = 0;
  std::array<uint32_t, 4> pack() const;
  static Beat unpack(const uint32_t words[4]);
};

// one 256-bit output record
struct Record {
  Flips flips;
  bool observable = false;
  bool failed = false;
  int cause = kNone;
  bool final_window = false;
  bool last = false;
  int generation = 0;
  uint32_t first_round = 0;
  int rounds = 0;
  uint64_t reserved = 0;             // bits 255:217, zero in every record
  std::array<uint32_t, 8> pack() const;
  static Record unpack(const uint32_t words[8]);
  std::string str() const;
};

// one window for the decoder core
struct WindowIn {
  std::vector<Checks> events;  // K rounds of detection events, before the carry
  Checks carry_in;
  bool final_window = false;   // closed top, every round committed
  Weights weights{};
};

struct WindowOut {
  std::vector<int> defects;        // dense vertex indices, ascending
  std::vector<int> grown;          // edge addresses, ascending
  std::vector<int> correction;     // edge addresses, ascending
  Flips flips;
  bool observable = false;
  Checks carry_out;
  bool defect_overflow = false;    // more than 512 defects
  bool peel_overflow = false;      // a cluster of more than 546 vertices
  int store_demand = 0;            // largest edge-store count of the specification's failure rule
  bool store_overflow = false;     // store_demand above 1,024: must fail
  int store_bound = 0;             // the specification's store bound, largest E + V + R of a growth step
  int bound_step = 0;              // growth step, from 1, where store_bound is first reached
  int bound_edges = 0;             // E, V and R of that step
  int bound_vertices = 0;
  int bound_kept = 0;
  int steps = 0;
  bool peel_fault = false;         // a seed left odd with no boundary link
  bool failed() const { return defect_overflow || peel_overflow || store_overflow; }
};

WindowOut decode_window(const WindowIn& in);

// lattice arithmetic, written from the specification
struct Edge {
  int addr = -1;
  int round = 0;
  int k = 0;
  int cls = 7;
  int qubit = -1;                   // -1 for timelike
  int a = -1;                       // lower endpoint, dense index
  int b = -1;                       // upper endpoint, dense index or kBoundary
};
bool edge_of(int addr, int rounds, bool top_open, Edge* out);        // false when the edge does not exist
std::vector<int> incident_edges(int vertex, int rounds, bool top_open);  // ascending addresses

// checks on a monitored correction
std::string incidence_check(const WindowIn& in, const std::vector<int>& correction_edges);
void recompute(const std::vector<int>& correction_edges, bool final_window, int rounds, Flips* flips,
               bool* observable, Checks* carry);

// stream level: runs, windows, records
class StreamModel {
 public:
  StreamModel();
  void reset();
  void on_beat(const Beat& beat);                 // every beat the slave took, in order
  void on_weights_written(const Weights& w);      // every WEIGHTS write, in order
  // compares the next record the master gave with the expectation; "" when it is accepted
  std::string check_record(const Record& dut, bool tlast);
  int pending_records() const;                    // records expected but not yet seen
  std::string summary() const;

  // counts since construction, not cleared by reset
  uint64_t sequence_errors() const { return sequence_errors_; }
  uint64_t dropped_beats() const { return dropped_; }
  bool resyncing() const { return mode_ == kResync; }
  bool run_open() const { return mode_ == kRun; }
  int generation() const { return generation_; }
  int mismatches() const { return mismatches_; }

  // test hook: opens a run as if rounds 0 to position - 1 had arrived with no event and every
  // window before (position / 13) - 1 had been reported; position is a nonzero multiple of 13
  void begin_run_at(uint64_t position);

 private:
  enum Mode { kResync, kIdle, kRun };
  struct Pending {
    bool closing = false;
    bool first_of_run = false;
    bool final_window = false;
    uint32_t first_round = 0;
    int rounds = 0;
    int settled = 0;               // tables that the window's opening has certainly taken
    std::vector<Checks> events;
  };
  struct Hypothesis {
    int table = 0;                 // index into tables_
    Checks carry;                  // carry into the next window
  };

  void start_run();
  void take_round(const Beat& beat, int settled);
  void close_run();
  std::string fail(const std::string& why);

  Mode mode_ = kResync;
  uint64_t position_ = 0;          // run position of the next round
  Checks meas_;
  std::deque<Checks> history_;
  std::deque<int> history_settled_;
  uint64_t history_base_ = 0;
  int beat_settled_ = 0;           // tables_ size at the previous beat
  uint64_t next_window_ = 0;
  std::deque<Pending> pending_;

  std::vector<Weights> tables_;    // reset table, then every write in order
  int generation_ = 0;
  std::vector<Hypothesis> hypotheses_;

  uint64_t sequence_errors_ = 0;
  uint64_t dropped_ = 0;
  int records_ = 0;
  int windows_ = 0;
  int finals_ = 0;
  int closings_ = 0;
  int predicted_failures_ = 0;
  int mismatches_ = 0;
  int generation_changes_ = 0;
  std::array<int, 6> failures_{};
};

}  // namespace sar

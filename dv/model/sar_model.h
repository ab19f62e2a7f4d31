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
  int steps = 0;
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
};

}  // namespace sar

#pragma once

#include <array>
#include <bitset>
#include <cstdint>
#include <deque>
#include <memory>
#include <optional>
#include <string>
#include <vector>

namespace bpd {

constexpr int kTorusRows = 12;
constexpr int kTorusCols = 6;
constexpr int kPositions = 72;
constexpr int kDataQubits = 144;
constexpr int kObservables = 12;
constexpr int kWindowRounds = 24;
constexpr int kCommitRounds = 12;
constexpr int kRingRounds = 36;
constexpr int kQueueDepth = 4;
constexpr int kCheckX = 0;
constexpr int kCheckZ = 1;

using Row = std::bitset<kPositions>;
using Mask = std::bitset<kDataQubits>;
using Beat = std::array<uint32_t, 4>;    // tdata[127:0], word 0 holds bits 31:0
using Words = std::array<uint32_t, 8>;   // tdata[255:0] of a record

// decoding parameters as the registers hold them
struct Params {
  int prior_data = 12;
  int prior_meas = 12;
  int alpha = 6;
  int strength0 = 0;
  std::array<int, 16> strength = {5, -2, 3, 0, 4, -1, 2, 1, 5, -2, 4, 1, 3, -1, 2, 0};
  int t0 = 16;
  int t = 8;
  int legs = 8;
  int budget = 6400;
  std::array<Mask, kObservables> obs_mask{};
};

// code of the specification's Code section
int qubit_of_check(int check_type, int edge, int check);  // position of the qubit on edge 0..5
int data_qubit(int check_type, int edge, int check);      // data qubit index 0..143
int check_of_qubit(int check_type, int edge, int qubit);  // check holding a qubit position on edge

// arithmetic of the belief propagation
int sat6(int value);
int sat10(int value);
int check_magnitude(int alpha, int smallest);  // (alpha m + 4) >> 3, at most 31
int effective_prior(int prior, int marginal, int strength);
int strength_index(int position, int cls, int round, int leg);
int leg_of(const Params& params, int global_iteration, int* iteration);

// numbering of a window's graph: E(q, t) is variable 144t + q, M(c, t) is 144R + 72t + c, and
// edge e of D(c, t) is slot 8 (72t + c) + e
inline int data_variable(int qubit, int round) { return kDataQubits * round + qubit; }
inline int meas_variable(int check, int round, int rounds) {
  return kDataQubits * rounds + kPositions * round + check;
}
inline int edge_slot(int check, int round, int edge) {
  return 8 * (kPositions * round + check) + edge;
}

// values of the first iterations of a decode, for the self-test
struct DecodeProbe {
  int iterations = 2;
  std::vector<std::vector<int>> marginal;  // [iteration][variable]
  std::vector<std::vector<int>> to_check;  // [iteration][slot], 0 where no edge
  std::vector<std::vector<int>> to_var;    // [iteration][slot]
  std::vector<std::vector<int>> prior;     // [iteration][variable], effective prior
};

// belief propagation on one window (specification, Belief propagation)
struct Decoded {
  bool converged = false;
  int global_iteration = -1;  // converging iteration n, or the last one run
  int leg = 0;
  int iteration = 0;
  int last_iteration = 0;     // N = T0 + (LEGS - 1) T - 1
  std::vector<std::bitset<kDataQubits>> data;  // decisions E(q, t), one entry per window round
  std::vector<Row> meas;                       // decisions M(c, t)
};
Decoded decode(int check_type, const std::vector<Row>& detectors, bool final_window,
               const Params& params);
// the same, stopping after iteration_limit (the last iteration whose decision the budget allows)
Decoded decode(int check_type, const std::vector<Row>& detectors, bool final_window,
               const Params& params, int iteration_limit, DecodeProbe* probe = nullptr);

// one record, unpacked
struct Record {
  Mask flips;
  uint16_t observables = 0;
  uint32_t first = 0;
  int rounds = 0;
  bool failed = false;
  bool final_window = false;
  bool last = false;
  int cause = 0;  // 0 converged, 1 legs, 2 budget, 3 sequence
  int leg = 0;
  int iteration = 0;
  Words pack() const;
  static Record unpack(const Words& words);
};

// an expected record with the cycle from which it must be valid at the pins
struct Expected {
  Record record;
  uint64_t valid_cycle = 0;
  int global_iteration = -1;  // for the iteration histogram, -1 when not converged
  bool closing = false;
  uint64_t beat_cycle = 0;    // cycle of the beat that completed the window

  // how the model reached it; the decisions of the converging iteration, or of the last one run
  // when the window failed, and none for a closing record
  bool projected = false;  // start not yet certain, a later transfer can still move it
  uint64_t start_cycle = 0;
  uint64_t end_cycle = 0;
  uint64_t run = 0;       // run number since the model was built
  int window = 0;         // k
  int window_rounds = 0;  // R
  Row carry_in;
  std::vector<Row> detectors;        // detection bits of window rounds 0 to R - 1, carry applied
  std::vector<Mask> data_decisions;  // E(q, t)
  std::vector<Row> meas_decisions;   // M(c, t), row R - 1 zero in a final window
  Params params;
};

// the whole block at transaction level, with the timing rules of the specification; the
// testbench reports every transfer at the pins with its cycle, in cycle order
class Model {
 public:
  explicit Model(int check_type);

  void reset();                                         // rst_n low
  void apb_write(uint64_t cycle, uint32_t addr, uint32_t data, uint32_t strobes);
  uint32_t apb_read(uint64_t cycle, uint32_t addr, bool* error) const;  // registers the model keeps
  void beat(uint64_t cycle, const Beat& data);          // beat taken in cycle
  void record_taken(uint64_t cycle);                    // head record taken in cycle

  // the next record the design must send, once the model can tell it; empty while it waits
  // for a beat or an earlier record to be taken
  std::optional<Expected> next_record() const;

  // s_axis_tready the design must show in cycle, given the transfers reported before it
  bool tready(uint64_t cycle) const;

  const Params& shadow() const;
  int ring_rounds(uint64_t cycle) const;
  int queued(uint64_t cycle) const;

  bool irq(uint64_t cycle) const;
  bool apb_write_error(uint32_t addr) const;
  // STATUS bits that apb_read gives exactly in cycle: ROUNDS, QUEUED and RECORD always; RESYNC,
  // RUN, BUSY and PENDING only from four cycles after the event that last moved them
  uint32_t status_exact_mask(uint64_t cycle) const;
  // windows and closing records declared whose record has not been taken
  int backlog() const;
  // the first report that the model could not accept (a beat while tready is low, a record taken
  // before it is valid or when none is due), empty while there is none
  const std::string& fault() const;

 private:
  struct State;
  std::shared_ptr<State> state_;
};

}  // namespace bpd

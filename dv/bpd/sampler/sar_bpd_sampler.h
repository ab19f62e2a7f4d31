#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "../model/sar_bpd_model.h"

namespace bpd {

// flip probability of each variable class
struct ErrorRates {
  double left = 0.001;
  double right = 0.001;
  double meas = 0.001;
  static ErrorRates uniform(double p) { return ErrorRates{p, p, p}; }
};

// the true errors of one run as one decoder sees them
struct History {
  std::vector<Mask> data;  // E(q, t): data qubit q flips before the measurement of round t
  std::vector<Row> meas;   // M(c, t): the measurement of check c in round t is wrong
  int rounds() const { return static_cast<int>(data.size()); }
  Mask total() const;  // xor of every data error of the run
};

// one error history of both Pauli types: the X-type decoder sees the Z errors with the X-type
// checks' measurement errors, the Z-type decoder the X errors with the Z-type checks'
struct PairHistory {
  History x_errors;
  History z_errors;
  const History& seen_by(int check_type) const {
    return check_type == kCheckX ? z_errors : x_errors;
  }
};

class Sampler {
 public:
  explicit Sampler(uint64_t seed);

  // a run of rounds rounds; the final round has no measurement error
  History sample(int rounds, const ErrorRates& rates);
  PairHistory sample_pair(int rounds, const ErrorRates& rates);

  uint64_t next() { return engine_(); }
  double uniform();

 private:
  std::mt19937_64 engine_;
};

// m[t] of check_type's checks: the syndrome of the data errors up to round t, xor M(c, t)
std::vector<Row> measurements(int check_type, const History& history);

// one beat per round with indices first, first + 1, ... and the final flag on the last
Beat make_beat(const Row& meas, uint32_t index, bool final_round);
std::vector<Beat> run_beats(const std::vector<Row>& measurements, uint32_t first = 0,
                            bool final_run = true);

}  // namespace bpd

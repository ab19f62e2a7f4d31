#include "sar_bpd_sampler.h"

#include "../check/sar_bpd_graph.h"

namespace bpd {

Mask History::total() const {
  Mask sum;
  for (const Mask& round : data) sum ^= round;
  return sum;
}

Sampler::Sampler(uint64_t seed) : engine_(seed) {}

// 53 random bits to [0, 1), the same on every host
double Sampler::uniform() { return static_cast<double>(engine_() >> 11) * 0x1.0p-53; }

History Sampler::sample(int rounds, const ErrorRates& rates) {
  History history;
  history.data.assign(rounds, Mask());
  history.meas.assign(rounds, Row());
  for (int t = 0; t < rounds; ++t) {
    for (int q = 0; q < kDataQubits; ++q) {
      double p = q < kPositions ? rates.left : rates.right;
      if (uniform() < p) history.data[t][q] = true;
    }
    for (int c = 0; c < kPositions; ++c) {
      bool draw = uniform() < rates.meas;
      if (t < rounds - 1) history.meas[t][c] = draw;
    }
  }
  return history;
}

PairHistory Sampler::sample_pair(int rounds, const ErrorRates& rates) {
  PairHistory pair;
  pair.x_errors = sample(rounds, rates);
  pair.z_errors = sample(rounds, rates);
  return pair;
}

std::vector<Row> measurements(int check_type, const History& history) {
  std::vector<Row> m(history.data.size());
  Mask accumulated;
  for (size_t t = 0; t < history.data.size(); ++t) {
    accumulated ^= history.data[t];
    m[t] = bpd_check::syndrome(check_type, accumulated);
    if (t < history.meas.size()) m[t] ^= history.meas[t];
  }
  return m;
}

Beat make_beat(const Row& meas, uint32_t index, bool final_round) {
  Beat beat{};
  for (int c = 0; c < kPositions; ++c)
    if (meas[c]) beat[c / 32] |= uint32_t(1) << (c % 32);
  if (final_round) beat[84 / 32] |= uint32_t(1) << (84 % 32);
  beat[3] = index;
  return beat;
}

std::vector<Beat> run_beats(const std::vector<Row>& measurements, uint32_t first, bool final_run) {
  std::vector<Beat> beats;
  for (size_t t = 0; t < measurements.size(); ++t) {
    bool last = final_run && t + 1 == measurements.size();
    beats.push_back(make_beat(measurements[t], first + static_cast<uint32_t>(t), last));
  }
  return beats;
}

}  // namespace bpd

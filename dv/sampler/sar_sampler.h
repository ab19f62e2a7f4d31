// stimulus for the decoder: sampled errors and directed defects
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "../model/sar_model.h"

namespace sar {

// xoshiro256** seeded through splitmix64, so streams do not depend on the C++ library
class Rng {
 public:
  explicit Rng(uint64_t seed = 1);
  uint64_t next();
  bool chance(double p);
  uint32_t below(uint32_t n);

 private:
  std::array<uint64_t, 4> state_;
};

using Rates = std::array<double, kClasses>;  // flip probability per edge class
Rates uniform_rates(double p);               // p for classes 0 to 6, 0 for class 7

struct RunStimulus {
  std::vector<int> errors;      // run-level edge addresses 337r + k, ascending
  std::vector<Checks> events;   // E[r]
  std::vector<Beat> beats;      // M[r] = M[r-1] xor E[r]
};

class Sampler {
 public:
  explicit Sampler(uint64_t seed, const Rates& rates = uniform_rates(0.001));
  void set_rates(const Rates& rates);
  Rng& rng() { return rng_; }

  // a run of the given rounds; no timelike or diagonal edge leaves the last round
  RunStimulus run(int rounds, bool final_flag = true, uint32_t first_index = 0);

  // detection events of one window graph, for decoding a window on its own
  std::vector<Checks> window(int rounds, bool top_open, std::vector<int>* errors = nullptr);

 private:
  Rng rng_;
  Rates rates_;
};

// directed stimulus
std::vector<Beat> beats_from_events(const std::vector<Checks>& events, bool final_flag = true,
                                    uint32_t first_index = 0);
std::vector<Checks> events_from_defects(int rounds, const std::vector<int>& vertices);  // 84r + c
std::vector<Checks> events_from_edges(int rounds, bool top_open, const std::vector<int>& edges);

}  // namespace sar

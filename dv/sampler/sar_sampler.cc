#include "sar_sampler.h"

#include <algorithm>
#include <cmath>
#include <limits>

namespace sar {

static uint64_t splitmix64(uint64_t* x) {
  uint64_t z = (*x += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

Rng::Rng(uint64_t seed) {
  uint64_t x = seed;
  for (auto& word : state_) word = splitmix64(&x);
}

uint64_t Rng::next() {
  uint64_t result = rotl(state_[1] * 5, 7) * 9;
  uint64_t t = state_[1] << 17;
  state_[2] ^= state_[0];
  state_[3] ^= state_[1];
  state_[1] ^= state_[2];
  state_[0] ^= state_[3];
  state_[2] ^= t;
  state_[3] = rotl(state_[3], 45);
  return result;
}

// the threshold is exact in binary, so the draw is the same on every host
bool Rng::chance(double p) {
  if (p <= 0.0) return false;
  if (p >= 1.0) return true;
  uint64_t threshold = static_cast<uint64_t>(std::ldexp(p, 64));
  return next() < threshold;
}

uint32_t Rng::below(uint32_t n) {
  return n == 0 ? 0 : static_cast<uint32_t>((next() >> 32) * n >> 32);
}

Rates uniform_rates(double p) {
  Rates rates{};
  for (int c = 0; c < kClasses - 1; ++c) rates[c] = p;
  return rates;
}

Sampler::Sampler(uint64_t seed, const Rates& rates) : rng_(seed), rates_(rates) {}

void Sampler::set_rates(const Rates& rates) { rates_ = rates; }

// round r of the run takes the edges of local round 0 of a two-round closed window, or of a
// one-round window for the last round, whose timelike and diagonal edges do not exist
RunStimulus Sampler::run(int rounds, bool final_flag, uint32_t first_index) {
  RunStimulus out;
  out.events.assign(rounds, Checks());
  for (int r = 0; r < rounds; ++r) {
    int span = r == rounds - 1 ? 1 : 2;
    for (int k = 0; k < kEdgesPerRound; ++k) {
      Edge edge;
      if (!edge_of(k, span, false, &edge)) continue;
      if (!rng_.chance(rates_[edge.cls])) continue;
      out.errors.push_back(kEdgesPerRound * r + k);
      out.events[r].flip(edge.a);
      if (edge.b != kBoundary) out.events[r + edge.b / kChecks].flip(edge.b % kChecks);
    }
  }
  out.beats = beats_from_events(out.events, final_flag, first_index);
  return out;
}

std::vector<Checks> Sampler::window(int rounds, bool top_open, std::vector<int>* errors) {
  std::vector<int> flipped;
  for (int addr = 0; addr < kEdgesPerRound * rounds; ++addr) {
    Edge edge;
    if (!edge_of(addr, rounds, top_open, &edge)) continue;
    if (rng_.chance(rates_[edge.cls])) flipped.push_back(addr);
  }
  if (errors) *errors = flipped;
  return events_from_edges(rounds, top_open, flipped);
}

std::vector<Beat> beats_from_events(const std::vector<Checks>& events, bool final_flag,
                                    uint32_t first_index) {
  std::vector<Beat> beats(events.size());
  Checks meas;
  for (size_t r = 0; r < events.size(); ++r) {
    meas ^= events[r];
    beats[r].meas = meas;
    beats[r].index = first_index + static_cast<uint32_t>(r);
    beats[r].final_flag = final_flag && r + 1 == events.size();
  }
  return beats;
}

std::vector<Checks> events_from_defects(int rounds, const std::vector<int>& vertices) {
  std::vector<Checks> events(rounds);
  for (int v : vertices) {
    if (v >= 0 && v / kChecks < rounds) events[v / kChecks].flip(v % kChecks);
  }
  return events;
}

std::vector<Checks> events_from_edges(int rounds, bool top_open, const std::vector<int>& edges) {
  std::vector<Checks> events(rounds);
  for (int addr : edges) {
    Edge edge;
    if (!edge_of(addr, rounds, top_open, &edge)) continue;
    events[edge.a / kChecks].flip(edge.a % kChecks);
    if (edge.b != kBoundary) events[edge.b / kChecks].flip(edge.b % kChecks);
  }
  return events;
}

}  // namespace sar

#include "sar_rfs_sampler.h"

#include <algorithm>
#include <cmath>

namespace rfs {

namespace {

constexpr double kPi = 3.14159265358979323846;

// 53 random bits to [0, 1), the same on every host
double unit(std::mt19937_64& engine) { return static_cast<double>(engine() >> 11) * 0x1.0p-53; }

int16_t saturate16(double value) {
  double rounded = std::floor(value + 0.5);
  if (rounded > 32767.0) return 32767;
  if (rounded < -32768.0) return -32768;
  return static_cast<int16_t>(rounded);
}

}  // namespace

// defaults: sigma 400 to 800, states 10 to 14 sigma apart on a random axis, so a draw lands on
// the wrong side of the bisector with a probability below 3e-7
IqSampler::IqSampler(uint64_t seed) : engine_(seed), params_(kIqQubits) {
  std::mt19937_64 setup(seed ^ 0x5246533149515041ull);
  for (auto& p : params_) {
    p.sigma = 400.0 + 400.0 * unit(setup);
    double separation = p.sigma * (10.0 + 4.0 * unit(setup));
    double angle = 2.0 * kPi * unit(setup);
    double centre_i = -10000.0 + 20000.0 * unit(setup);
    double centre_q = -10000.0 + 20000.0 * unit(setup);
    double half_i = 0.5 * separation * std::cos(angle);
    double half_q = 0.5 * separation * std::sin(angle);
    p.mean_i[0] = centre_i - half_i;
    p.mean_q[0] = centre_q - half_q;
    p.mean_i[1] = centre_i + half_i;
    p.mean_q[1] = centre_q + half_q;
  }
}

void IqSampler::set_params(int qubit, const IqParams& p) { params_.at(qubit) = p; }

const IqParams& IqSampler::params(int qubit) const { return params_.at(qubit); }

// Box-Muller, keeping the second value of each pair
double IqSampler::normal() {
  if (spare_valid_) {
    spare_valid_ = false;
    return spare_;
  }
  double u1 = 1.0 - unit(engine_);
  double u2 = unit(engine_);
  double radius = std::sqrt(-2.0 * std::log(u1));
  spare_ = radius * std::sin(2.0 * kPi * u2);
  spare_valid_ = true;
  return radius * std::cos(2.0 * kPi * u2);
}

void IqSampler::draw(int qubit, int state, int16_t* i, int16_t* q) {
  const IqParams& p = params_.at(qubit);
  int s = state ? 1 : 0;
  *i = saturate16(p.mean_i[s] + p.sigma * normal());
  *q = saturate16(p.mean_q[s] + p.sigma * normal());
}

void IqSampler::table_entry(int qubit, int16_t* wi, int16_t* wq, int32_t* th) const {
  const IqParams& p = params_.at(qubit);
  double delta_i = p.mean_i[1] - p.mean_i[0];
  double delta_q = p.mean_q[1] - p.mean_q[0];
  double largest = std::max(std::fabs(delta_i), std::fabs(delta_q));
  double scale = largest > 0.0 ? 32767.0 / largest : 0.0;
  *wi = saturate16(delta_i * scale);
  *wq = saturate16(delta_q * scale);

  double mid_i = 0.5 * (p.mean_i[0] + p.mean_i[1]);
  double mid_q = 0.5 * (p.mean_q[0] + p.mean_q[1]);
  double threshold = std::floor(*wi * mid_i + *wq * mid_q + 0.5);
  threshold = std::min(std::max(threshold, -2147483648.0), 2147483647.0);
  *th = static_cast<int32_t>(threshold);
}

uint64_t IqSampler::beat(int qubit, int16_t i, int16_t q) {
  return static_cast<uint64_t>(static_cast<uint16_t>(qubit)) |
         static_cast<uint64_t>(static_cast<uint16_t>(i)) << 32 |
         static_cast<uint64_t>(static_cast<uint16_t>(q)) << 48;
}

int discriminate(int16_t wi, int16_t wq, int32_t th, int16_t i, int16_t q) {
  int64_t sum = static_cast<int64_t>(wi) * i + static_cast<int64_t>(wq) * q;
  return sum >= th ? 1 : 0;
}

}  // namespace rfs

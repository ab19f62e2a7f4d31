#pragma once

#include <cstdint>
#include <random>
#include <vector>

namespace rfs {

constexpr int kIqQubits = 337;

struct IqParams {
  double mean_i[2];  // index is the qubit state
  double mean_q[2];
  double sigma;
};

class IqSampler {
 public:
  explicit IqSampler(uint64_t seed);
  void set_params(int qubit, const IqParams& p);
  const IqParams& params(int qubit) const;

  // one Gaussian draw per qubit state, saturated to 16 bits
  void draw(int qubit, int state, int16_t* i, int16_t* q);

  // perpendicular bisector of the two means, weights scaled to the 16-bit range
  void table_entry(int qubit, int16_t* wi, int16_t* wq, int32_t* th) const;

  static uint64_t beat(int qubit, int16_t i, int16_t q);

 private:
  double normal();

  std::mt19937_64 engine_;
  std::vector<IqParams> params_;
  bool spare_valid_ = false;
  double spare_ = 0.0;
};

// the bit the discriminator gives for one entry, computed exactly
int discriminate(int16_t wi, int16_t wq, int32_t th, int16_t i, int16_t q);

}  // namespace rfs

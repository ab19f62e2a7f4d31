#include "patch.h"

#include <array>

namespace rfs_system {

int turn(int decoder_qubit) {
  int r = decoder_qubit / kSide;
  int c = decoder_qubit % kSide;
  return kSide * c + kSide - 1 - r;
}

int unturn(int patch_qubit) {
  int r = patch_qubit / kSide;
  int c = patch_qubit % kSide;
  return kSide * (kSide - 1 - c) + r;
}

Data turn(const Data& decoder_mask) {
  Data out;
  for (int q = 0; q < kData; ++q)
    if (decoder_mask[q]) out.set(turn(q));
  return out;
}

Data plaquette(int row, int col) {
  Data mask;
  for (int dr = 0; dr < 2; ++dr) {
    for (int dc = 0; dc < 2; ++dc) {
      int r = row - 1 + dr;
      int c = col - 1 + dc;
      if (r >= 0 && r < kSide && c >= 0 && c < kSide) mask.set(kSide * r + c);
    }
  }
  return mask;
}

const Data& support(int type, int check) {
  static const auto table = [] {
    std::array<std::array<Data, kChecks>, 2> t;
    for (int c = 0; c < kChecks; ++c) {
      int row = c / 6;
      int col = 2 * (c % 6) + 1 + (row % 2);
      t[kTypeX][c] = plaquette(row, col);
      t[kTypeZ][c] = turn(t[kTypeX][c]);
    }
    return t;
  }();
  return table[type][check];
}

Data row_zero() {
  Data mask;
  for (int c = 0; c < kSide; ++c) mask.set(c);
  return mask;
}

Data column_zero() {
  Data mask;
  for (int r = 0; r < kSide; ++r) mask.set(kSide * r);
  return mask;
}

Data group_mask(Basis basis) { return basis == kBasisZ ? row_zero() : column_zero(); }

Checks parities(int type, const Data& data) {
  Checks out;
  for (int c = 0; c < kChecks; ++c) out[c] = parity(support(type, c) & data);
  return out;
}

// X-type checks see Z errors and Z-type checks see X errors. The readout of the data type's
// basis adds a random product of the other type's checks, which leaves every parity unchanged,
// and the other logical operator when the patch was prepared in logical state 1.
Experiment sample(sar::Rng& rng, Basis basis, int rounds, double p) {
  Experiment e;
  e.basis = basis;
  e.rounds = rounds;
  auto flip_data = [&](Data* errors) {
    for (int q = 0; q < kData; ++q) {
      if (!rng.chance(p)) continue;
      errors->flip(q);
      ++e.error_count;
    }
  };
  for (int t = 0; t < rounds; ++t) {
    for (int type = 0; type < 2; ++type) {
      flip_data(&e.errors[type]);
      Checks bits = parities(type, e.errors[type]);
      for (int c = 0; c < kChecks; ++c) {
        if (!rng.chance(p)) continue;
        bits.flip(c);
        ++e.error_count;
      }
      e.check_bits[type].push_back(bits);
    }
  }

  int type = data_type(basis);
  flip_data(&e.errors[type]);
  Data product;
  for (int c = 0; c < kChecks; ++c)
    if (rng.next() & 1) product ^= support(1 - type, c);
  e.logical = rng.next() & 1;
  if (e.logical) product ^= group_mask(basis == kBasisZ ? kBasisX : kBasisZ);
  e.data_bits = e.errors[type] ^ product;
  return e;
}

BeatPlan plan_beats(Basis basis, const std::vector<Checks> measured[2], const Data& data_bits) {
  BeatPlan plan;
  int last = int(measured[0].size()) - 1;
  int type = data_type(basis);
  for (int t = 0; t <= last; ++t) {
    for (int k = 0; k < 2; ++k) {
      sar::Beat beat;
      beat.meas = measured[k][t];
      beat.index = uint32_t(t);
      beat.final_flag = t == last && k != type;
      plan.beats[k].push_back(beat);
    }
  }
  sar::Beat closing;
  closing.meas = parities(type, data_bits);
  closing.index = uint32_t(last + 1);
  closing.final_flag = true;
  plan.beats[type].push_back(closing);
  return plan;
}

// windows of 26 rounds commit 13; the final round closes the last window
Decode decode_run(const std::vector<sar::Beat>& beats) {
  Decode d;
  std::vector<Checks> events;
  Checks previous;
  for (const auto& beat : beats) {
    events.push_back(beat.meas ^ previous);
    previous = beat.meas;
  }
  sar::Weights weights;
  weights.fill(8);
  Checks carry;
  int total = int(events.size());
  for (int window = 0;; ++window) {
    int first = sar::kHalfRounds * window;
    bool final_window = first + sar::kWindowRounds >= total;
    if (final_window && !beats.back().final_flag) break;
    sar::WindowIn in;
    in.events.assign(events.begin() + first,
                     events.begin() + (final_window ? total : first + sar::kWindowRounds));
    in.carry_in = window == 0 ? Checks() : carry;
    in.final_window = final_window;
    in.weights = weights;
    sar::WindowOut out = sar::decode_window(in);
    ++d.windows;
    if (out.failed() || out.peel_fault) {
      d.failed = true;
      carry.reset();
    } else {
      d.flips ^= out.flips;
      carry = out.carry_out;
    }
    if (final_window) break;
  }
  return d;
}

Data to_patch(int type, const Data& decoder_flips) {
  return type == kTypeZ ? turn(decoder_flips) : decoder_flips;
}

}  // namespace rfs_system

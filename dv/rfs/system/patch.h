#pragma once

#include <bitset>
#include <cstdint>
#include <vector>

#include "../../model/sar_model.h"
#include "../../sampler/sar_sampler.h"

namespace rfs_system {

constexpr int kSide = 13;
constexpr int kData = 169;
constexpr int kChecks = 84;
constexpr int kXCheckBase = 169;
constexpr int kZCheckBase = 253;
constexpr int kPatchQubits = 337;

enum Basis : int { kBasisZ = 0, kBasisX = 1 };
enum CheckType : int { kTypeX = 0, kTypeZ = 1 };

using Data = std::bitset<kData>;
using Checks = sar::Checks;

// decoder data qubit 13r + c to patch qubit 13c + 12 - r, and back
int turn(int decoder_qubit);
int unturn(int patch_qubit);
Data turn(const Data& decoder_mask);

// data qubits of decoder plaquette (i, j), decoder numbering
Data plaquette(int row, int col);

// data qubits of check c of one type, patch numbering
const Data& support(int type, int check);

Data row_zero();
Data column_zero();
Data group_mask(Basis basis);  // row 0 for the Z basis, column 0 for the X basis

// check bits of one type from data bits in patch numbering
Checks parities(int type, const Data& data);

// a memory experiment of the patch, prepared in a random logical state of the basis with every
// check at 0: data-qubit errors and measurement errors with one probability, rounds 0 to
// rounds - 1 of checks of both types, then data errors and one readout of every data qubit
struct Experiment {
  Basis basis = kBasisZ;
  int rounds = 0;
  std::vector<Checks> check_bits[2];  // [type][round]
  Data data_bits;                     // final readout, patch numbering
  Data errors[2];                     // accumulated errors seen by each type, patch numbering
  bool logical = false;               // prepared logical state, the true outcome
  int error_count = 0;
};

Experiment sample(sar::Rng& rng, Basis basis, int rounds, double p);

// the type whose round is formed from data for a basis
inline int data_type(Basis basis) { return basis == kBasisZ ? kTypeZ : kTypeX; }

// what both decoders receive: rounds 0 to rounds - 1 of measured check bits, the last of
// them final for the other type, and one round from data bits, final, for the data type
struct BeatPlan {
  std::vector<sar::Beat> beats[2];
};
BeatPlan plan_beats(Basis basis, const std::vector<Checks> measured[2], const Data& data_bits);

// windows of one run as the decoder forms them, decoded by the model with the reset weights
struct Decode {
  Data flips;   // decoder numbering
  bool failed = false;
  int windows = 0;
};
Decode decode_run(const std::vector<sar::Beat>& beats);

// flips of a decoder in patch numbering
Data to_patch(int type, const Data& decoder_flips);

inline bool parity(const Data& bits) { return bits.count() & 1; }

}  // namespace rfs_system

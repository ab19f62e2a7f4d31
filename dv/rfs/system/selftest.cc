#include <cstdio>
#include <string>

#include "../sampler/sar_rfs_sampler.h"
#include "patch.h"

using namespace rfs_system;

namespace {

int failures = 0;

void expect(bool ok, const std::string& what) {
  std::printf("%s %s\n", ok ? "ok  " : "FAIL", what.c_str());
  if (!ok) ++failures;
}

void sampler_checks() {
  rfs::IqSampler first(11);
  rfs::IqSampler second(11);
  rfs::IqSampler other(12);
  bool same = true;
  bool differs = false;
  for (int n = 0; n < 1000; ++n) {
    int16_t i1, q1, i2, q2, i3, q3;
    first.draw(n % 337, n & 1, &i1, &q1);
    second.draw(n % 337, n & 1, &i2, &q2);
    other.draw(n % 337, n & 1, &i3, &q3);
    same = same && i1 == i2 && q1 == q2;
    differs = differs || i1 != i3 || q1 != q3;
  }
  expect(same, "sampler: one seed gives one stream");
  expect(differs, "sampler: another seed gives another stream");

  int wrong = 0;
  int spread = 0;
  bool in_range = true;
  for (int q = 0; q < 337; ++q) {
    int16_t wi, wq;
    int32_t th;
    first.table_entry(q, &wi, &wq, &th);
    in_range = in_range && (wi == 32767 || wi == -32767 || wq == 32767 || wq == -32767);
    const rfs::IqParams& p = first.params(q);
    if (q > 0 && p.mean_i[0] != first.params(q - 1).mean_i[0]) ++spread;
    for (int n = 0; n < 400; ++n) {
      int16_t i, iq;
      first.draw(q, n & 1, &i, &iq);
      if (rfs::discriminate(wi, wq, th, i, iq) != (n & 1)) ++wrong;
    }
    int mean_bit[2];
    for (int s = 0; s < 2; ++s) {
      auto round16 = [](double v) { return static_cast<int16_t>(v < 0 ? v - 0.5 : v + 0.5); };
      mean_bit[s] = rfs::discriminate(wi, wq, th, round16(p.mean_i[s]), round16(p.mean_q[s]));
    }
    if (mean_bit[0] != 0 || mean_bit[1] != 1) ++wrong;
  }
  expect(wrong == 0, "sampler: the table separates every draw of 337 qubits (" +
                         std::to_string(wrong) + " wrong)");
  expect(in_range, "sampler: weights use the 16-bit range");
  expect(spread == 336, "sampler: the means differ from qubit to qubit");

  rfs::IqParams flat{{-1000.0, 1000.0}, {0.0, 0.0}, 10.0};
  first.set_params(5, flat);
  int16_t wi, wq;
  int32_t th;
  first.table_entry(5, &wi, &wq, &th);
  expect(wi == 32767 && wq == 0 && th == 0, "sampler: bisector of a flat pair");
  int16_t i, q;
  rfs::IqParams far{{40000.0, 40000.0}, {-40000.0, -40000.0}, 1.0};
  first.set_params(6, far);
  first.draw(6, 0, &i, &q);
  expect(i == 32767 && q == -32768, "sampler: draws saturate to 16 bits");
  expect(rfs::IqSampler::beat(336, -2, 0x1234) == 0x1234FFFE00000150ull, "sampler: beat fields");
}

void lattice_checks() {
  bool commute = true;
  int pairs = 0;
  for (int a = 0; a < kChecks; ++a) {
    for (int b = 0; b < kChecks; ++b) {
      size_t shared = (support(kTypeX, a) & support(kTypeZ, b)).count();
      if (shared != 0 && shared != 2) commute = false;
      ++pairs;
    }
  }
  expect(commute && pairs == 7056, "lattice: every X-type check commutes with every Z-type check");

  bool logical = true;
  for (int c = 0; c < kChecks; ++c) {
    logical = logical && !parity(support(kTypeX, c) & row_zero());
    logical = logical && !parity(support(kTypeZ, c) & column_zero());
  }
  expect(logical, "lattice: row 0 commutes with the X-type checks, column 0 with the Z-type checks");
  expect(parity(row_zero() & column_zero()), "lattice: the logical operators anticommute");

  bool inverse = true;
  for (int q = 0; q < kData; ++q) inverse = inverse && unturn(turn(q)) == q && turn(unturn(q)) == q;
  expect(inverse, "lattice: the turn and its inverse");
  expect(turn(13) == 11 && turn(0) == 12 && turn(12) == 168 && unturn(0) == 156,
         "lattice: turn of decoder qubits (1, 0), (0, 0) and (0, 12)");
  expect(turn(column_zero()) == row_zero(), "lattice: decoder column 0 turns onto patch row 0");

  // Z-type weight-two checks lie on data columns 0 and 12
  bool edges = true;
  for (int c = 0; c < kChecks; ++c) {
    const Data& s = support(kTypeZ, c);
    if (s.count() != 2) continue;
    int col = -1;
    for (int q = 0; q < kData; ++q) {
      if (!s[q]) continue;
      if (col < 0) col = q % kSide;
      edges = edges && q % kSide == col && (col == 0 || col == kSide - 1);
    }
  }
  expect(edges, "lattice: Z-type weight-two checks sit on columns 0 and 12");

  // the X-type incidence is the decoder's own
  bool incidence = true;
  for (int q = 0; q < kData; ++q) {
    sar::Edge edge;
    if (!sar::edge_of(q, 1, false, &edge)) {
      incidence = false;
      continue;
    }
    Checks from_edge;
    from_edge.set(edge.a);
    if (edge.b != sar::kBoundary) from_edge.set(edge.b);
    Data single;
    single.set(q);
    incidence = incidence && parities(kTypeX, single) == from_edge;
  }
  expect(incidence, "lattice: X-type supports match the decoder's spacelike edges");
}

// decodes runs of both bases and counts how often a wrong orientation changes the outcome
void outcome_checks() {
  const int runs = 60;
  for (int b = 0; b < 2; ++b) {
    Basis basis = Basis(b);
    int type = data_type(basis);
    const char* name = basis == kBasisZ ? "Z basis" : "X basis";
    int right = 0;
    int failed = 0;
    int unturned_wrong = 0;
    int reversed_wrong = 0;
    int incidence_wrong = 0;
    int errors = 0;
    int data_rounds_wrong = 0;
    sar::Rng rng(100 + b);
    for (int n = 0; n < runs; ++n) {
      Experiment e = sample(rng, basis, 40, 0.001);
      errors += e.error_count;
      BeatPlan plan = plan_beats(basis, e.check_bits, e.data_bits);
      if (plan.beats[type].back().meas != parities(type, e.errors[type])) ++data_rounds_wrong;
      Decode d = decode_run(plan.beats[type]);
      if (d.failed) {
        ++failed;
        continue;
      }
      Data group = group_mask(basis);
      bool raw = parity(e.data_bits & group);
      bool outcome = raw ^ parity(to_patch(type, d.flips) & group);
      if (outcome == e.logical) ++right;

      // a Z-type record applied without the turn, or turned the other way
      if (type == kTypeZ) {
        Data unturned = d.flips;
        Data reversed;
        for (int q = 0; q < kData; ++q)
          if (d.flips[q]) reversed.set(unturn(q));
        if ((raw ^ parity(unturned & group)) != e.logical) ++unturned_wrong;
        if ((raw ^ parity(reversed & group)) != e.logical) ++reversed_wrong;
      }

      // a round from data formed with the other type's incidence
      BeatPlan bad = plan;
      bad.beats[type].back().meas = parities(1 - type, e.data_bits);
      Decode dbad = decode_run(bad.beats[type]);
      bool bad_outcome = raw ^ parity(to_patch(type, dbad.flips) & group);
      if (dbad.failed || bad_outcome != e.logical) ++incidence_wrong;
    }
    std::printf("figure: %s, %d runs of 40 rounds at 0.1%%, %d faults sampled, %d decoded right, "
                "%d failed; wrong incidence from data changes %d outcomes\n",
                name, runs, errors, right, failed, incidence_wrong);
    expect(data_rounds_wrong == 0,
           std::string(name) + ": the round from data shows the errors, not the random readout");
    expect(right == runs, std::string(name) + ": the model decodes every run to the true outcome");
    expect(incidence_wrong >= runs / 5,
           std::string(name) + ": a round from data with the wrong incidence is seen");
    if (type == kTypeZ) {
      std::printf("figure: Z basis, a Z-type record without the turn changes %d outcomes, turned "
                  "the other way %d\n",
                  unturned_wrong, reversed_wrong);
      expect(unturned_wrong > 0 && reversed_wrong > 0,
             std::string(name) + ": a Z-type record in the wrong orientation is seen");
    }
  }
}

}  // namespace

int main() {
  sampler_checks();
  lattice_checks();
  outcome_checks();
  std::printf("selftest: %d failed\n", failures);
  return failures ? 1 : 0;
}

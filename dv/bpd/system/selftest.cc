#include <cstdio>
#include <string>

#include "../check/sar_bpd_graph.h"
#include "experiment.h"

using namespace bpd_system;

namespace {

int failures = 0;

void expect(bool ok, const std::string& what) {
  std::printf("%s %s\n", ok ? "ok  " : "FAIL", what.c_str());
  if (!ok) ++failures;
}

const char* type_name(int type) { return type == bpd::kCheckX ? "X-type" : "Z-type"; }

void mask_checks(const std::array<std::vector<Mask>, kTypes>& masks) {
  for (int type = 0; type < kTypes; ++type) {
    std::string name = type_name(type);
    expect(masks[type].size() == 12, name + " masks: 12");

    // the masks commute with the other type's checks, so a stabilizer of that type leaves them
    // alone, and they are independent of the own checks
    bpd_check::Gf2Matrix own = bpd_check::check_matrix(type);
    bpd_check::Gf2Matrix other = bpd_check::check_matrix(1 - type);
    bool commute = true;
    for (const Mask& m : masks[type]) commute &= bpd_check::syndrome(other, m).none();
    expect(commute, name + " masks lie in the kernel of the other matrix");

    bpd_check::Gf2Matrix stacked(own.rows() + 12, bpd::kDataQubits);
    for (int r = 0; r < own.rows(); ++r)
      for (int q = 0; q < bpd::kDataQubits; ++q) stacked.set(r, q, own.get(r, q));
    for (int j = 0; j < 12; ++j)
      for (int q = 0; q < bpd::kDataQubits; ++q) stacked.set(own.rows() + j, q, masks[type][j][q]);
    expect(bpd_check::rank(stacked) == 66 + 12, name + " masks independent of the own checks");

    bool blind = true;
    for (int r = 0; r < other.rows(); ++r) {
      Mask stabilizer;
      for (int q = 0; q < bpd::kDataQubits; ++q) stabilizer[q] = other.get(r, q);
      blind &= parities(stabilizer, masks[type]) == 0;
    }
    expect(blind, name + " masks ignore the stabilizers of the decoded error type");

    // a logical operator of the decoder's error type flips some observable
    std::vector<bpd_check::QubitRow> kernel = bpd_check::kernel(own);
    bool seen = false;
    for (const auto& v : kernel) {
      Mask m;
      for (int q = 0; q < bpd::kDataQubits; ++q) m[q] = v[q];
      seen |= parities(m, masks[type]) != 0;
    }
    expect(seen, name + " masks see a logical error");
  }
}

void sampler_checks() {
  bpd::Sampler a(3), b(3), c(4);
  bpd::PairHistory first = a.sample_pair(30, bpd::ErrorRates::uniform(0.05));
  bpd::PairHistory second = b.sample_pair(30, bpd::ErrorRates::uniform(0.05));
  bpd::PairHistory other = c.sample_pair(30, bpd::ErrorRates::uniform(0.05));
  expect(first.x_errors.data == second.x_errors.data && first.z_errors.meas == second.z_errors.meas,
         "sampler: one seed gives one history");
  expect(first.x_errors.data != other.x_errors.data, "sampler: another seed another history");
  expect(first.x_errors.meas.back().none() && first.z_errors.meas.back().none(),
         "sampler: no measurement error in the final round");

  bpd::Sampler counting(9);
  bpd::ErrorRates rates{0.01, 0.02, 0.03};
  bpd::History h = counting.sample(2000, rates);
  int left = 0, right = 0, meas = 0;
  for (int t = 0; t < h.rounds(); ++t) {
    for (int q = 0; q < bpd::kPositions; ++q) left += h.data[t][q];
    for (int q = bpd::kPositions; q < bpd::kDataQubits; ++q) right += h.data[t][q];
    meas += int(h.meas[t].count());
  }
  // expected 1,440, 2,880 and 4,318, each within five standard deviations
  expect(left > 1250 && left < 1630, "sampler: left rate " + std::to_string(left));
  expect(right > 2610 && right < 3150, "sampler: right rate " + std::to_string(right));
  expect(meas > 3990 && meas < 4650, "sampler: measurement rate " + std::to_string(meas));

  std::vector<bpd::Beat> beats = bpd::run_beats(std::vector<bpd::Row>(3), 7);
  expect(beats.size() == 3 && beats[0][3] == 7 && beats[2][3] == 9 && !(beats[1][2] >> 20 & 1) &&
             (beats[2][2] >> 20 & 1),
         "sampler: beat indices and the final flag");
}

// the experiment with the model in place of the design: records taken when valid
int model_runs(uint64_t seed, int runs, int rounds, double p, int* not_checked) {
  bpd::Sampler sampler(seed);
  auto masks = logical_masks();
  int wrong = 0;
  for (int run = 0; run < runs; ++run) {
    RunPlan plan = plan_run(&sampler, rounds, bpd::ErrorRates::uniform(p));
    for (int type = 0; type < kTypes; ++type) {
      bpd::Model model(type);
      for (int j = 0; j < 12; ++j)
        for (int w = 0; w < 5; ++w)
          model.apb_write(uint64_t(5 * j + w), kRegObs + 0x20 * j + 4 * w,
                          mask_word(masks[type][j], w), 0xF);
      RunTally tally;
      uint64_t now = 100;
      size_t next = 0;
      while ((next < plan.beats[type].size() || model.backlog() != 0) && now < 10000000) {
        if (next < plan.beats[type].size() && now % 575 == 0 && model.tready(now))
          model.beat(now, plan.beats[type][next++]);
        auto r = model.next_record();
        if (r && r->valid_cycle <= now) {
          tally.add(r->record, masks[type]);
          model.record_taken(now);
        }
        ++now;
      }
      Judgement j = judge(type, plan.errors.seen_by(type), tally, tally, masks[type]);
      if (!j.checked) ++*not_checked;
      if (j.checked && !j.correct) ++wrong;
      if (!tally.problems.empty() || !tally.closed || !model.fault().empty()) ++wrong;
    }
  }
  return wrong;
}

}  // namespace

int main() {
  auto masks = logical_masks();
  mask_checks(masks);
  sampler_checks();
  int not_checked = 0;
  int wrong = model_runs(1, 4, 40, 0.002, &not_checked);
  expect(wrong == 0, "model experiment: 4 runs of 40 rounds on both types, bookkeeping holds");
  std::printf("figure: model runs not vouched for %d of 8\n", not_checked);
  std::printf("bpd system selftest: %d failures\n", failures);
  return failures ? 1 : 0;
}

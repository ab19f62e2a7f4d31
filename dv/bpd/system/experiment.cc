#include "experiment.h"

#include "../check/sar_bpd_graph.h"

namespace bpd_system {

std::array<std::vector<Mask>, kTypes> logical_masks() {
  std::array<std::vector<Mask>, kTypes> masks;
  for (int type = 0; type < kTypes; ++type) masks[type] = bpd_check::logical_basis(type);
  return masks;
}

uint32_t mask_word(const Mask& mask, int word) {
  uint32_t value = 0;
  for (int b = 0; b < 32; ++b) {
    int q = 32 * word + b;
    if (q < bpd::kDataQubits && mask[q]) value |= uint32_t(1) << b;
  }
  return value;
}

uint16_t parities(const Mask& error, const std::vector<Mask>& masks) {
  uint16_t bits = 0;
  for (size_t j = 0; j < masks.size(); ++j)
    if ((error & masks[j]).count() % 2) bits |= uint16_t(1) << j;
  return bits;
}

RunPlan plan_run(bpd::Sampler* sampler, int rounds, const bpd::ErrorRates& rates) {
  RunPlan plan;
  plan.errors = sampler->sample_pair(rounds, rates);
  for (int type = 0; type < kTypes; ++type)
    plan.beats[type] = bpd::run_beats(bpd::measurements(type, plan.errors.seen_by(type)));
  return plan;
}

void RunTally::add(const Record& record, const std::vector<Mask>& masks) {
  ++records;
  if (record.failed) ++failed;
  if (record.last) closed = true;
  uint16_t expected = parities(record.flips, masks);
  if (record.observables != expected) {
    problems.push_back("record of round " + std::to_string(record.first) + " has observables " +
                       std::to_string(record.observables) + ", its flip mask gives " +
                       std::to_string(expected));
  }
  correction ^= record.flips;
  observables ^= record.observables;
}

Judgement judge(int type, const bpd::History& truth, const RunTally& seen, const RunTally& model,
                const std::vector<Mask>& masks) {
  Judgement j;
  Mask total = truth.total();
  uint16_t outcome = parities(total, masks);
  bool model_right = model.failed == 0 &&
                     bpd_check::syndrome(type, total ^ model.correction).none() &&
                     model.observables == outcome;
  if (!model_right) {
    j.note =
        model.failed ? "a window fails in the model" : "the model decodes it to a logical error";
    return j;
  }
  j.checked = true;
  j.correct = seen.observables == outcome && seen.failed == 0 &&
              bpd_check::syndrome(type, total ^ seen.correction).none();
  if (!j.correct) {
    j.note = "observables " + std::to_string(seen.observables) + ", the sampled errors give " +
             std::to_string(outcome) + (seen.failed ? ", with failed windows" : "");
  }
  return j;
}

}  // namespace bpd_system

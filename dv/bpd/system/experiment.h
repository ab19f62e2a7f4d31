#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "../model/sar_bpd_model.h"
#include "../sampler/sar_bpd_sampler.h"

namespace bpd_system {

using bpd::Beat;
using bpd::Mask;
using bpd::Record;

constexpr int kTypes = 2;
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegCntWindows = 0x030;
constexpr uint32_t kRegCntConverged = 0x034;
constexpr uint32_t kRegCntFailed = 0x038;
constexpr uint32_t kRegCntSeqErr = 0x040;
constexpr uint32_t kRegCntBeats = 0x044;
constexpr uint32_t kRegObs = 0x100;
constexpr uint32_t kIdValue = 0x53425044;

// observable masks of each type's decoder, by elimination over GF(2)
std::array<std::vector<Mask>, kTypes> logical_masks();

// register word w of a mask
uint32_t mask_word(const Mask& mask, int word);

uint16_t parities(const Mask& error, const std::vector<Mask>& masks);

// one run of the experiment: the errors, and the beats each decoder is sent
struct RunPlan {
  bpd::PairHistory errors;
  std::array<std::vector<Beat>, kTypes> beats;
};
RunPlan plan_run(bpd::Sampler* sampler, int rounds, const bpd::ErrorRates& rates);

// the records of one decoder in one run
struct RunTally {
  Mask correction;
  uint16_t observables = 0;
  int records = 0;
  int failed = 0;
  bool closed = false;
  std::vector<std::string> problems;

  void add(const Record& record, const std::vector<Mask>& masks);
};

// a run's verdict for one decoder: the records' observables against the logical outcome of the
// sampled errors, vouched for only where the model decodes the same run correctly
struct Judgement {
  bool checked = false;
  bool correct = false;
  std::string note;
};
Judgement judge(int type, const bpd::History& truth, const RunTally& seen, const RunTally& model,
                const std::vector<Mask>& masks);

}  // namespace bpd_system

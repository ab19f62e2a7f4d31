#include "scoreboard.h"

#include <algorithm>
#include <cstdio>
#include <map>

namespace top {

sar::Weights unpack_weights(uint32_t value) {
  sar::Weights w{};
  for (int k = 0; k < sar::kClasses; ++k) w[k] = (value >> (4 * k)) & 0xF;
  return w;
}

uint32_t byte_merge(uint32_t old_value, uint32_t data, uint32_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; ++b) {
    if ((strb >> b) & 1) mask |= 0xFFu << (8 * b);
  }
  return (old_value & ~mask) | (data & mask);
}

static std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

static std::string checks_hex(const sar::Checks& c) {
  std::string bits = c.to_string();
  std::string out;
  for (size_t i = 0; i < bits.size(); i += 4) {
    int nibble = 0;
    for (size_t j = i; j < i + 4 && j < bits.size(); ++j) nibble = nibble * 2 + (bits[j] == '1');
    out += "0123456789abcdef"[nibble];
  }
  return out;
}

// run log

void RunLog::reset() {
  runs_.clear();
  open_ = false;
}

// index 0 starts a run, the expected index extends the open one and any other beat closes it,
// which is all that the measurement bits of a run depend on
void RunLog::on_beat(const sar::Beat& beat, uint64_t cycle) {
  if (open_ && !runs_.empty() && beat.index == runs_.back().meas.size()) {
    runs_.back().meas.push_back(beat.meas);
    runs_.back().taken.push_back(cycle);
  } else if (beat.index == 0) {
    runs_.emplace_back();
    runs_.back().meas.push_back(beat.meas);
    runs_.back().taken.push_back(cycle);
    open_ = true;
  } else {
    open_ = false;
    return;
  }
  if (beat.final_flag) open_ = false;
}

// scoreboard

void Scoreboard::note(const std::string& text) { std::printf("note: %s\n", text.c_str()); }

void Scoreboard::error(uint64_t cycle, const std::string& text) {
  std::string line = "cycle " + std::to_string(cycle) + ": " + text;
  if (errors.size() < 20) std::printf("error: %s\n", line.c_str());
  errors.push_back(line);
}

void Scoreboard::reset(uint64_t cycle) {
  (void)cycle;
  model_.reset();
  monitor_.reset();
  runs_.reset();
  csr_ = CsrExpect();
  csr_.dropped_base = model_.dropped_beats();
  csr_.seq_base = model_.sequence_errors();
  open_generations_.clear();
  tables_.fill(0);
  tables_[0] = kWeightsReset;
  written_.assign(1, kWeightsReset);
  clear_pending_ = false;
}

void Scoreboard::on_open(uint64_t cycle) {
  if (trace) {
    std::printf("trace: cycle %llu opening, weights %s\n", static_cast<unsigned long long>(cycle),
                csr_.weights_pending ? "pending" : "unchanged");
  }
  if (csr_.weights_pending) {
    csr_.active_weights = csr_.weights;
    csr_.generation = (csr_.generation + 1) % 16;
    tables_[csr_.generation] = csr_.active_weights;
    csr_.weights_pending = false;
  }
  if (csr_.budget_pending) {
    csr_.active_budget = csr_.budget;
    csr_.budget_pending = false;
  }
  open_generations_.push_back(csr_.generation);
}

void Scoreboard::on_beat(const sar::Beat& beat, uint64_t cycle) {
  ++beats;
  model_.on_beat(beat);
  runs_.on_beat(beat, cycle);
}

bool Scoreboard::expected_read(uint32_t addr, uint32_t* value) const {
  uint32_t a = addr & 0xFFC;
  uint64_t saturate = 0xFFFFFFFFull;
  auto count = [&](uint64_t n) { return static_cast<uint32_t>(std::min(n, saturate)); };
  switch (a) {
    case kRegId: *value = kIdValue; return true;
    case kRegCtrl: *value = csr_.hist_shift << 8; return true;
    case kRegStatus: return false;
    case kRegBudget: *value = csr_.budget; return true;
    case kRegWeights: *value = csr_.weights; return true;
    case kRegActiveWeights: *value = csr_.active_weights; return true;
    case kRegLatLast: *value = static_cast<uint32_t>(csr_.lat_last); return true;
    case kRegLatMax: *value = static_cast<uint32_t>(csr_.lat_max); return true;
    case kRegCntRecords: *value = count(csr_.records); return true;
    case kRegCntFailBudget: *value = count(csr_.fails[sar::kBudget]); return true;
    case kRegCntFailDefect: *value = count(csr_.fails[sar::kDefect]); return true;
    case kRegCntFailEdge: *value = count(csr_.fails[sar::kEdge]); return true;
    case kRegCntFailPeel: *value = count(csr_.fails[sar::kPeel]); return true;
    case kRegCntFailSeq: *value = count(csr_.fails[sar::kSequence]); return true;
    case kRegCntDropped: *value = count(model_.dropped_beats() - csr_.dropped_base); return true;
    case kRegCntSeqErr: *value = count(model_.sequence_errors() - csr_.seq_base); return true;
    default: break;
  }
  if (a >= kRegHist && a < kRegEnd) {
    *value = count(csr_.hist[(a - kRegHist) / 4]);
    return true;
  }
  *value = 0;
  return true;
}

// status of a block with no run open, no window and nothing queued
uint32_t Scoreboard::expected_status_idle() const {
  uint32_t status = 0;
  if (model_.resyncing()) status |= 1u << 0;
  if (model_.run_open()) status |= 1u << 1;
  if (csr_.weights_pending) status |= 1u << 4;
  if (csr_.budget_pending) status |= 1u << 5;
  status |= static_cast<uint32_t>(csr_.generation) << 8;
  return status;
}

bool Scoreboard::on_apb(bool write, uint32_t addr, uint32_t data, uint32_t strb, uint32_t rdata,
                        bool error_seen, uint64_t cycle) {
  uint32_t a = addr & 0xFFC;
  bool error_expected = !mapped(a) || (write && !writable(a));
  bool ok = true;
  if (trace) {
    std::printf("trace: cycle %llu APB %s 0x%03x data 0x%08x strb 0x%x rdata 0x%08x error %d\n",
                static_cast<unsigned long long>(cycle), write ? "write" : "read", a, data, strb,
                rdata, error_seen);
  }
  if (error_seen != error_expected) {
    error(cycle, std::string("APB ") + (write ? "write" : "read") + " of " + hex(a) +
                     ": pslverr " + std::to_string(error_seen) + ", expected " +
                     std::to_string(error_expected));
    ok = false;
  }
  if (!write) {
    if (!mapped(a) && rdata != 0) {
      error(cycle, "read of unmapped " + hex(a) + " returned " + hex(rdata));
      ok = false;
    }
    if (a == kRegId || a == kRegCtrl || a == kRegBudget || a == kRegWeights) {
      uint32_t value = 0;
      expected_read(a, &value);
      if (rdata != value) {
        error(cycle, "read of " + hex(a) + " returned " + hex(rdata) + ", expected " + hex(value));
        ok = false;
      }
    }
    return ok;
  }
  if (error_expected) return ok;

  switch (a) {
    case kRegCtrl: {
      uint32_t merged = byte_merge(csr_.hist_shift << 8, data, strb);
      csr_.hist_shift = (merged >> 8) & 0xF;
      if ((strb & 1) && (data & 1)) clear_pending_ = true;
      break;
    }
    case kRegBudget: {
      // a write that selects none of the register's bytes changes nothing and marks nothing
      if ((strb & 0x3) == 0) break;
      uint32_t merged = byte_merge(csr_.budget, data, strb) & 0xFFFF;
      csr_.budget = std::max(merged, kBudgetMin);
      csr_.budget_pending = true;
      break;
    }
    case kRegWeights: {
      if (strb == 0) break;
      csr_.weights = byte_merge(csr_.weights, data, strb);
      csr_.weights_pending = true;
      written_.push_back(csr_.weights);
      model_.on_weights_written(unpack_weights(csr_.weights));
      break;
    }
    default: break;
  }
  return ok;
}

void Scoreboard::end_cycle(uint64_t cycle) {
  (void)cycle;
  if (!clear_pending_) return;
  clear_pending_ = false;
  csr_.lat_last = 0;
  csr_.lat_max = 0;
  csr_.hist.fill(0);
  csr_.records = 0;
  csr_.fails.fill(0);
  csr_.dropped_base = model_.dropped_beats();
  csr_.seq_base = model_.sequence_errors();
}

void Scoreboard::on_record(const std::array<uint32_t, 8>& words, bool tlast, uint64_t cycle) {
  sar::Record rec = sar::Record::unpack(words.data());
  ++records;
  if (trace) {
    std::printf("trace: cycle %llu record %s\n", static_cast<unsigned long long>(cycle),
                rec.str().c_str());
  }
  std::string verdict = model_.check_record(rec, tlast);
  if (!verdict.empty()) error(cycle, "record " + std::to_string(records) + ": " + verdict);
  if (rec.last != tlast) error(cycle, "record bit 175 differs from m_axis_tlast");

  CommitGroup group;
  bool have_group = !monitor_.commits.empty();
  if (have_group) {
    group = monitor_.commits.front();
    monitor_.commits.pop_front();
    if (group.failed != rec.failed) {
      error(cycle, "commit_req had rec_failed " + std::to_string(group.failed) +
                       " and the record has failed " + std::to_string(rec.failed));
    }
  } else {
    error(cycle, "record without commit_req: " + rec.str());
  }

  if (open_generations_.empty()) {
    error(cycle, "record without a window opening");
  } else {
    int generation = open_generations_.front();
    open_generations_.pop_front();
    if (rec.generation != generation) {
      error(cycle, "record generation " + std::to_string(rec.generation) +
                       ", the opening took generation " + std::to_string(generation));
    }
  }

  // counters and latency
  csr_.records++;
  if (rec.failed) {
    ++failed_records;
    causes[rec.cause & 7]++;
    csr_.fails[rec.cause & 7]++;
  }
  Run* run = runs_.front();
  bool closing = rec.failed && rec.cause == sar::kSequence;
  if (!run) {
    error(cycle, "record for no run the slave took: " + rec.str());
  } else if (!closing) {
    uint64_t last = rec.first_round + (rec.final_window ? rec.rounds : sar::kWindowRounds) - 1;
    if (rec.final_window && rec.rounds == 0) last = rec.first_round;
    if (last >= run->taken.size()) {
      error(cycle, "record ends at round " + std::to_string(last) + ", which was never taken");
    } else {
      uint64_t latency = std::min<uint64_t>(cycle - run->taken[last], kLatencyMax);
      latencies_.push_back(latency);
      csr_.lat_last = latency;
      csr_.lat_max = std::max(csr_.lat_max, latency);
      csr_.hist[std::min<uint64_t>(latency >> csr_.hist_shift, 15)]++;
    }
  }

  // carry pulse for every record that neither failed nor is final
  sar::Checks dut_carry;
  bool have_carry = false;
  if (!rec.failed && !rec.final_window) {
    if (monitor_.carries.empty()) {
      error(cycle, "no carry.valid for a window that neither failed nor is final");
    } else {
      dut_carry = monitor_.carries.front();
      monitor_.carries.pop_front();
      have_carry = true;
    }
  }

  if (run) {
    if (rec.failed && rec.cause == sar::kEdge) check_edge_store(rec, *run, cycle);
    if (!rec.failed && have_group) {
      check_window(rec, group, *run, have_carry ? &dut_carry : nullptr, cycle);
    } else {
      run->carry_valid = false;
    }
    if (tlast) runs_.pop();
  }
}

// the window of a record, decoded with the table of its opening and the carry it received
bool Scoreboard::window_input(const sar::Record& rec, const Run& run, sar::WindowIn* in) const {
  int rounds = rec.final_window ? rec.rounds : sar::kWindowRounds;
  uint64_t first = rec.first_round;
  if (rounds < 1 || first + rounds > run.meas.size()) return false;
  in->final_window = rec.final_window;
  in->weights = unpack_weights(tables_[rec.generation & 15]);
  in->carry_in = run.carry_valid ? run.carry : sar::Checks();
  in->events.clear();
  for (int t = 0; t < rounds; ++t) {
    uint64_t r = first + t;
    sar::Checks events = run.meas[r];
    if (r > 0) events ^= run.meas[r - 1];
    in->events.push_back(events);
  }
  return true;
}

void Scoreboard::check_window(const sar::Record& rec, const CommitGroup& group, Run& run,
                              const sar::Checks* dut_carry, uint64_t cycle) {
  int rounds = rec.final_window ? rec.rounds : sar::kWindowRounds;
  uint64_t first = rec.first_round;
  sar::WindowIn in;
  if (!window_input(rec, run, &in)) {
    error(cycle, "window at round " + std::to_string(first) + " of " + std::to_string(rounds) +
                     " rounds is beyond the rounds taken");
    run.carry_valid = false;
    return;
  }
  if (group.top_open != !rec.final_window || group.last_round != rounds - 1) {
    error(cycle, "window at round " + std::to_string(first) + ": top_open " +
                     std::to_string(group.top_open) + " last_round " +
                     std::to_string(group.last_round) + " at commit_req, expected " +
                     std::to_string(!rec.final_window) + " and " + std::to_string(rounds - 1));
  }

  sar::WindowOut out = sar::decode_window(in);

  // edges emitted an odd number of times
  std::map<int, int> emitted;
  for (int addr : group.edges) emitted[addr] ^= 1;
  std::vector<int> correction;
  for (const auto& [addr, odd] : emitted) {
    if (odd) correction.push_back(addr);
  }
  ++windows_checked;
  edges_checked += group.edges.size();
  std::string where = "window at round " + std::to_string(first) + ": ";

  std::string incidence = sar::incidence_check(in, correction);
  if (!incidence.empty()) error(cycle, where + "incidence check: " + incidence);

  sar::Flips flips;
  bool observable = false;
  sar::Checks carry;
  sar::recompute(correction, rec.final_window, rounds, &flips, &observable, &carry);
  if (flips != rec.flips || observable != rec.observable) {
    error(cycle, where + "flip mask or observable differs from the correction edges (" +
                     std::to_string(correction.size()) + " edges, observable " +
                     std::to_string(observable) + ", record " + std::to_string(rec.observable) +
                     ")");
  }
  if (correction != out.correction) {
    std::string table_hint;
    for (size_t i = 0; i < written_.size(); ++i) {
      sar::WindowIn other = in;
      other.weights = unpack_weights(written_[i]);
      if (written_[i] != tables_[rec.generation & 15] &&
          sar::decode_window(other).correction == correction) {
        table_hint = ", they match the table " + hex(written_[i]) + " written " +
                     (i ? "as write " + std::to_string(i) : "at reset");
        break;
      }
    }
    error(cycle, where + "correction edges differ from the model's (" +
                     std::to_string(correction.size()) + " seen, " +
                     std::to_string(out.correction.size()) + " expected with table " +
                     hex(tables_[rec.generation & 15]) + ")" + table_hint);
  }
  if (!rec.final_window) {
    if (dut_carry) {
      if (*dut_carry != out.carry_out) {
        error(cycle, where + "carry " + checks_hex(*dut_carry) + ", expected " +
                         checks_hex(out.carry_out));
      }
      if (*dut_carry != carry) error(cycle, where + "carry differs from the correction edges");
    }
    run.carry = out.carry_out;
    run.carry_valid = true;
  } else {
    run.carry_valid = false;
  }
}

// no window whose store bound is 1,024 or less may fail on the edge store
void Scoreboard::check_edge_store(const sar::Record& rec, const Run& run, uint64_t cycle) {
  std::string where = "window at round " + std::to_string(rec.first_round) + ": ";
  sar::WindowIn in;
  if (!window_input(rec, run, &in)) {
    error(cycle, where + "failed with cause edge store, and its rounds were not all taken");
    return;
  }
  sar::WindowOut out = sar::decode_window(in);
  if (out.store_bound > sar::kStoreDepth) return;
  error(cycle, where + "failed with cause edge store, but its store bound is " +
                   std::to_string(out.store_bound) + " (E " + std::to_string(out.bound_edges) +
                   ", V " + std::to_string(out.bound_vertices) + ", R " +
                   std::to_string(out.bound_kept) + " in growth step " +
                   std::to_string(out.bound_step) + "), which does not exceed " +
                   std::to_string(sar::kStoreDepth));
}

void Scoreboard::finish() {
  if (model_.pending_records() != 0) {
    error(0, std::to_string(model_.pending_records()) + " expected records never left");
  }
  if (!monitor_.commits.empty()) {
    error(0, std::to_string(monitor_.commits.size()) + " commit_req pulses without a record");
  }
  if (!monitor_.carries.empty()) {
    error(0, std::to_string(monitor_.carries.size()) + " carry pulses without a record");
  }
  for (const auto& text : monitor_.errors) error(0, "monitor: " + text);
  monitor_.errors.clear();
  std::printf("%s\n", model_.summary().c_str());
}

}  // namespace top

#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "../../common/case_runner.h"
#include "../../common/verilated_top.h"
#include "../model/sar_rfs_isa.h"
#include "../model/sar_rfs_map.h"
#include "../sampler/sar_rfs_sampler.h"
#include "Vtb_rfs_system.h"
#include "patch.h"
#include "verilated.h"

using namespace rfs_system;
namespace isa = rfs::isa;
using namespace rfs::regs;
using sar_cases::kFail;
using sar_cases::kNotChecked;
using sar_cases::kPass;
using sar_cases::Verdict;

namespace {

// program
constexpr int kRoundPeriod = 575;
constexpr uint16_t kGateDelay = 20;
constexpr uint16_t kReadoutDelay = 80;
constexpr uint16_t kRoundDelay = kRoundPeriod - kGateDelay - kReadoutDelay;
constexpr int kGatePort = 0;
constexpr int kReadoutPort = 1;
constexpr int kOutcomePort = 2;
constexpr uint32_t kGateMask = 0xFFFFFFFF;
constexpr uint32_t kReadoutMask = 0x0000FFFF;
constexpr uint32_t kOutcomeMask = 0x00000001;
constexpr uint8_t kGateCode = 0x01;
constexpr uint8_t kCheckCode = 0x11;
constexpr uint8_t kDataCode = 0x12;
constexpr uint8_t kOutcomeCode = 0xA0;
constexpr uint16_t kLoopStart = 2;
constexpr uint16_t kOneTarget = 16;
constexpr uint16_t kHaltZero = 15;
constexpr uint16_t kHaltOne = 17;
constexpr uint32_t kTimeout = 400000;

using sar_cases::Case;
using sar_cases::Failure;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

struct Event {
  int port = 0;
  uint64_t time = 0;
  uint32_t mask = 0;
  uint8_t code = 0;
};

struct Access {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  std::function<void(uint32_t rdata, bool error)> done;
};

// the system top, one call of cycle() per clock period
class System {
 public:
  explicit System(const Case& c) : top_({}, c.seed, "SAR_COVERAGE_DIR") { top_.pins().eval(); }

  Vtb_rfs_system& pins() { return top_.pins(); }
  void settle() {
    top_.pins().clk = 0;
    top_.pins().eval();
  }
  void edge() { top_.clock(); }
  bool errored() const { return top_.errored(); }

 private:
  sar_cases::VerilatedTop<Vtb_rfs_system> top_;
};

class Bench {
 public:
  explicit Bench(const Case& c)
      : rng_(c.seed),
        iq_(c.seed * 0x9E3779B97F4A7C15ull + 1),
        system_(c),
        basis_(c.text("basis", "z") == "x" ? kBasisX : kBasisZ),
        rounds_(static_cast<int>(c.integer("rounds", 40))),
        runs_(static_cast<int>(c.integer("runs", 2))),
        p_(c.real("p", 0.001)),
        gap_(c.real("gap", 0.1)),
        readout_latency_(static_cast<int>(c.integer("latency", 24))),
        trace_(c.integer("trace", 0) != 0) {
    if (rounds_ < 2) throw Failure("rounds must be at least 2");
  }

  void run();
  bool finish();
  bool fully_checked() const { return not_checked_ == 0; }

 private:
  // clocking and drivers
  void cycle();
  void run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  void apb(bool write, uint32_t addr, uint32_t data,
           std::function<void(uint32_t, bool)> done = nullptr);
  uint32_t read(uint32_t addr);
  void write(uint32_t addr, uint32_t data);
  void error(const std::string& text);
  int64_t timer(uint64_t cycle) const { return int64_t(cycle) - int64_t(start_cycle_) - 1; }

  // the experiment
  void configure();
  std::vector<uint64_t> program() const;
  void one_run(int index);
  void on_event(int port, uint32_t mask, uint8_t code);
  void on_beat(int type, const uint32_t* words);
  void on_record(int type, const uint32_t* words, bool last);
  void check_after_run(int index);

  sar::Rng rng_;
  rfs::IqSampler iq_;
  System system_;
  Basis basis_;
  int rounds_;
  int runs_;
  double p_;
  double gap_;
  int readout_latency_;
  bool trace_;

  uint64_t now_ = 0;
  bool rst_n_ = false;
  std::vector<std::string> errors_;

  // APB master
  std::deque<Access> apb_queue_;
  Access apb_current_;
  int apb_phase_ = 0;
  uint64_t apb_cycle_ = 0;

  // IQ source
  struct Iq {
    uint64_t due = 0;
    uint64_t data = 0;
  };
  std::deque<Iq> iq_queue_;
  uint64_t iq_taken_ = 0;

  // the run in flight
  uint64_t start_cycle_ = 0;
  bool running_ = false;
  int readouts_ = 0;
  std::vector<Checks> measured_[2];
  std::vector<std::vector<uint64_t>> readout_beats_;  // IQ beats of each readout
  Data data_measured_;
  BeatPlan plan_;
  size_t beats_seen_[2] = {0, 0};
  std::deque<Event> expected_events_;
  std::vector<Event> outcome_events_;
  Data frame_[2];  // patch numbering: [0] X frame from Z-type records, [1] Z frame from X-type
  bool record_failed_ = false;
  uint64_t last_record_ = 0;

  // totals since reset
  sar::StreamModel decoder_model_[2];
  uint64_t counts_[kCounters] = {};
  uint64_t sent_[2] = {0, 0};
  int checked_ = 0;
  int not_checked_ = 0;
};

void Bench::error(const std::string& text) {
  std::string line = "cycle " + std::to_string(now_) + ": " + text;
  std::printf("error: %s\n", line.c_str());
  errors_.push_back(line);
  if (errors_.size() > 40) throw Failure("too many errors");
}

// drive, settle, observe, clock
void Bench::cycle() {
  Vtb_rfs_system& p = system_.pins();
  p.rst_n = rst_n_;
  p.trig_in = 0;
  p.pprot = 0;

  bool iq_valid = rst_n_ && !iq_queue_.empty() && iq_queue_.front().due <= now_;
  p.s_iq_tvalid = iq_valid;
  p.s_iq_tdata = iq_valid ? iq_queue_.front().data : 0;

  if (apb_phase_ == 0 && !apb_queue_.empty() && rst_n_) {
    apb_current_ = apb_queue_.front();
    apb_queue_.pop_front();
    apb_phase_ = 1;
  }
  p.psel = apb_phase_ != 0;
  p.penable = apb_phase_ == 2;
  p.pwrite = apb_current_.write;
  p.paddr = apb_current_.addr;
  p.pwdata = apb_current_.write ? apb_current_.data : 0;
  p.pstrb = apb_current_.write ? 0xF : 0;
  system_.settle();

  if (bool(p.s_iq_tready) != rst_n_) error("s_iq_tready differs from rst_n");
  if (bool(p.rec_x_tready) != rst_n_ || bool(p.rec_z_tready) != rst_n_)
    error("a record tready differs from rst_n");
  if (iq_valid && p.s_iq_tready) {
    iq_queue_.pop_front();
    ++iq_taken_;
  }

  uint16_t valid = p.ev_valid;
  for (int port = 0; port < 16; ++port) {
    uint32_t mask = p.ev_mask[port];
    uint8_t code = static_cast<uint8_t>(p.ev_code[port / 4] >> (8 * (port % 4)));
    if (valid >> port & 1) {
      ++counts_[kCntEvents];
      on_event(port, mask, code);
    } else if (mask || code) {
      error("port " + std::to_string(port) + " drives a mask or code without ev_valid");
    }
  }

  if (p.syn_x_tvalid && p.syn_x_tready) on_beat(kTypeX, p.syn_x_tdata.data());
  if (p.syn_z_tvalid && p.syn_z_tready) on_beat(kTypeZ, p.syn_z_tdata.data());
  if (p.rec_x_tvalid && p.rec_x_tready) on_record(kTypeX, p.rec_x_tdata.data(), p.rec_x_tlast);
  if (p.rec_z_tvalid && p.rec_z_tready) on_record(kTypeZ, p.rec_z_tdata.data(), p.rec_z_tlast);

  bool apb_done = false;
  uint32_t rdata = p.prdata;
  bool slverr = p.pslverr;
  if (apb_phase_ == 2 && p.pready) {
    apb_done = true;
    apb_cycle_ = now_;
  }
  system_.edge();
  ++now_;

  if (apb_phase_ == 1) {
    apb_phase_ = 2;
  } else if (apb_done) {
    apb_phase_ = 0;
    if (trace_) {
      std::printf("cycle %llu: APB %s %s data %s%s\n", static_cast<unsigned long long>(apb_cycle_),
                  apb_current_.write ? "write" : "read", hex(apb_current_.addr).c_str(),
                  hex(apb_current_.write ? apb_current_.data : rdata).c_str(), slverr ? " pslverr" : "");
    }
    if (apb_current_.done) apb_current_.done(rdata, slverr);
  }
  if (system_.errored()) throw Failure("the simulation stopped on an assertion or $finish");
}

void Bench::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t end = now_ + limit;
  while (!done()) {
    if (now_ >= end) throw Failure("no " + what + " within " + std::to_string(limit) + " cycles");
    cycle();
  }
}

void Bench::apb(bool write, uint32_t addr, uint32_t data, std::function<void(uint32_t, bool)> done) {
  Access access;
  access.write = write;
  access.addr = addr;
  access.data = data;
  access.done = std::move(done);
  apb_queue_.push_back(access);
}

uint32_t Bench::read(uint32_t addr) {
  bool finished = false;
  uint32_t value = 0;
  apb(false, addr, 0, [&](uint32_t rdata, bool slverr) {
    finished = true;
    value = rdata;
    if (slverr) error("read of " + hex(addr) + " ends with pslverr");
  });
  run_until([&] { return finished; }, 1000, "APB read of " + hex(addr));
  return value;
}

void Bench::write(uint32_t addr, uint32_t data) {
  bool finished = false;
  apb(true, addr, data, [&, addr](uint32_t, bool slverr) {
    finished = true;
    if (slverr) error("write of " + hex(addr) + " ends with pslverr");
  });
  run_until([&] { return finished; }, 1000, "APB write of " + hex(addr));
}

// one round per period: gates, readout, ROUND of both types; the last check round ends the
// other type's run, and the data round ends the data type's run
std::vector<uint64_t> Bench::program() const {
  int type = data_type(basis_);
  bool x = type == kTypeX;
  uint32_t group = basis_ == kBasisZ ? 0 : 1;
  isa::Frame frame = basis_ == kBasisZ ? isa::kFrameX : isa::kFrameZ;
  uint16_t loops = static_cast<uint16_t>(rounds_ - 1);
  return {
      isa::frame_clear(),
      isa::set(0, loops),
      isa::event(kGatePort, kGateMask, kGateCode, kGateDelay),
      isa::event(kReadoutPort, kReadoutMask, kCheckCode, kReadoutDelay),
      isa::round(true, true, false, false, kRoundDelay),
      isa::loop(0, kLoopStart),
      isa::event(kGatePort, kGateMask, kGateCode, kGateDelay),
      isa::event(kReadoutPort, kReadoutMask, kCheckCode, kReadoutDelay),
      isa::round(!x, x, true, false, kRoundDelay),
      isa::round(x, !x, false, false, 0),
      isa::event(kReadoutPort, kReadoutMask, kDataCode, kGateDelay + kReadoutDelay),
      isa::round(x, !x, true, true, kRoundDelay),
      isa::sync(true, true),
      isa::branch(isa::kGroup, group, false, true, kOneTarget, frame),
      isa::event(kOutcomePort, kOutcomeMask, kOutcomeCode, 0),
      isa::halt(),
      isa::event(kOutcomePort, kOutcomeMask, kOutcomeCode | 1, 0),
      isa::halt(),
  };
}

void Bench::configure() {
  rst_n_ = false;
  for (int n = 0; n < 8; ++n) cycle();
  rst_n_ = true;
  cycle();

  uint32_t id = read(kRegId);
  if (id != kIdValue) error("ID reads " + hex(id));

  for (int q = 0; q < kPatchQubits; ++q) {
    int16_t wi, wq;
    int32_t th;
    iq_.table_entry(q, &wi, &wq, &th);
    write(kRegTable + 8 * q, uint32_t(uint16_t(wi)) | uint32_t(uint16_t(wq)) << 16);
    write(kRegTable + 8 * q + 4, uint32_t(th));
  }
  for (int g = 0; g < 2; ++g) {
    Data mask = group_mask(g == 0 ? kBasisZ : kBasisX);
    for (int k = 0; k < 11; ++k) {
      uint32_t word = 0;
      for (int b = 0; b < 32; ++b)
        if (32 * k + b < kData && mask[32 * k + b]) word |= 1u << b;
      write(kRegGroup + 0x40 * g + 4 * k, word);
    }
  }
  std::vector<uint64_t> code = program();
  for (size_t a = 0; a < code.size(); ++a) {
    write(kRegProgram + 8 * a, uint32_t(code[a]));
    write(kRegProgram + 8 * a + 4, uint32_t(code[a] >> 32));
  }

  // a read back of the windows before readout is enabled
  for (int q : {0, 168, 169, 336}) {
    int16_t wi, wq;
    int32_t th;
    iq_.table_entry(q, &wi, &wq, &th);
    uint32_t weights = read(kRegTable + 8 * q);
    uint32_t threshold = read(kRegTable + 8 * q + 4);
    if (weights != (uint32_t(uint16_t(wi)) | uint32_t(uint16_t(wq)) << 16) || threshold != uint32_t(th))
      error("table entry of qubit " + std::to_string(q) + " reads back " + hex(weights) + " " +
            hex(threshold));
  }
  for (size_t a = 0; a < code.size(); ++a) {
    uint64_t word = read(kRegProgram + 8 * a) | uint64_t(read(kRegProgram + 8 * a + 4)) << 32;
    if (word != code[a]) error("program word " + std::to_string(a) + " reads back " + hex(word));
  }

  write(kRegTimeout, kTimeout);
  write(kRegCtrl, kCtrlReadoutEn);
}

void Bench::on_event(int port, uint32_t mask, uint8_t code) {
  int64_t time = timer(now_);
  std::string seen = "event on port " + std::to_string(port) + " at timer " + std::to_string(time) +
                     " mask " + hex(mask) + " code " + hex(code);
  if (!running_) {
    error(seen + " outside a run");
    return;
  }
  if (port == kOutcomePort) {
    outcome_events_.push_back(Event{port, uint64_t(time), mask, code});
    if (mask != kOutcomeMask || (code & 0xFE) != kOutcomeCode) error(seen + ", not an outcome event");
    return;
  }
  if (expected_events_.empty()) {
    error(seen + ", none expected");
    return;
  }
  Event want = expected_events_.front();
  expected_events_.pop_front();
  if (want.port != port || int64_t(want.time) != time || want.mask != mask || want.code != code) {
    error(seen + ", expected port " + std::to_string(want.port) + " at timer " +
          std::to_string(want.time) + " mask " + hex(want.mask) + " code " + hex(want.code));
  }

  // the readout pulse starts the IQ results of its round
  if (port != kReadoutPort) return;
  if (readouts_ >= int(readout_beats_.size())) {
    error(seen + ", more readouts than rounds");
    return;
  }
  std::vector<uint64_t> order = readout_beats_[readouts_++];
  for (size_t n = order.size(); n > 1; --n) std::swap(order[n - 1], order[rng_.below(uint32_t(n))]);
  uint64_t due = now_ + readout_latency_;
  for (uint64_t beat : order) {
    if (gap_ > 0 && rng_.chance(gap_)) due += 1 + rng_.below(3);
    iq_queue_.push_back(Iq{due++, beat});
    ++counts_[kCntIq];
  }
}

void Bench::on_beat(int type, const uint32_t* words) {
  const char* name = type == kTypeX ? "X-type" : "Z-type";
  sar::Beat seen = sar::Beat::unpack(words);
  ++counts_[type == kTypeX ? kCntRoundsX : kCntRoundsZ];
  decoder_model_[type].on_beat(seen);
  size_t k = beats_seen_[type]++;
  uint32_t zero = (words[2] >> 21) & 0x7FF;
  if (zero) error(std::string(name) + " round beat " + std::to_string(k) + " has bits 95:85 set");
  if (!running_ || k >= plan_.beats[type].size()) {
    error(std::string(name) + " round beat " + std::to_string(seen.index) + " not expected");
    return;
  }
  const sar::Beat& want = plan_.beats[type][k];
  if (seen.meas != want.meas || seen.index != want.index || seen.final_flag != want.final_flag) {
    std::string diff;
    for (int c = 0; c < kChecks; ++c)
      if (seen.meas[c] != want.meas[c]) diff += " " + std::to_string(c);
    error(std::string(name) + " round beat " + std::to_string(k) + ": index " +
          std::to_string(seen.index) + " final " + std::to_string(seen.final_flag) +
          ", expected index " + std::to_string(want.index) + " final " +
          std::to_string(want.final_flag) + (diff.empty() ? "" : ", checks differ:" + diff));
  }
}

void Bench::on_record(int type, const uint32_t* words, bool last) {
  const char* name = type == kTypeX ? "X-type" : "Z-type";
  sar::Record record = sar::Record::unpack(words);
  ++counts_[type == kTypeX ? kCntRecordsX : kCntRecordsZ];
  last_record_ = now_;
  if (record.failed) {
    ++counts_[kCntFailed];
    record_failed_ = true;
  }
  std::string why = decoder_model_[type].check_record(record, last);
  if (!why.empty()) error(std::string(name) + " decoder: " + why);
  if (type == kTypeX) {
    frame_[1] ^= to_patch(kTypeX, record.flips);
  } else {
    frame_[0] ^= to_patch(kTypeZ, record.flips);
  }
}

void Bench::one_run(int index) {
  Experiment e = sample(rng_, basis_, rounds_, p_);
  int type = data_type(basis_);

  // IQ beats of every readout, and the bits that the table gives for them
  for (int k = 0; k < 2; ++k) measured_[k].assign(rounds_, Checks());
  data_measured_.reset();
  readout_beats_.assign(rounds_ + 1, {});
  auto measure = [&](int t, int qubit, int state) {
    int16_t i = 0, q = 0, wi = 0, wq = 0;
    int32_t th = 0;
    iq_.draw(qubit, state, &i, &q);
    iq_.table_entry(qubit, &wi, &wq, &th);
    readout_beats_[t].push_back(rfs::IqSampler::beat(qubit, i, q));
    return rfs::discriminate(wi, wq, th, i, q) != 0;
  };
  for (int t = 0; t < rounds_; ++t) {
    for (int c = 0; c < kChecks; ++c) {
      measured_[kTypeX][t][c] = measure(t, kXCheckBase + c, e.check_bits[kTypeX][t][c]);
      measured_[kTypeZ][t][c] = measure(t, kZCheckBase + c, e.check_bits[kTypeZ][t][c]);
    }
  }
  for (int q = 0; q < kData; ++q) data_measured_[q] = measure(rounds_, q, e.data_bits[q]);
  plan_ = plan_beats(basis_, measured_, data_measured_);

  beats_seen_[0] = beats_seen_[1] = 0;
  readouts_ = 0;
  outcome_events_.clear();
  frame_[0].reset();
  frame_[1].reset();
  record_failed_ = false;
  last_record_ = 0;

  expected_events_.clear();
  for (int t = 0; t <= rounds_; ++t) {
    uint64_t base = uint64_t(kRoundPeriod) * t;
    if (t < rounds_) expected_events_.push_back(Event{kGatePort, base + kGateDelay, kGateMask, kGateCode});
    expected_events_.push_back(Event{kReadoutPort, base + kGateDelay + kReadoutDelay, kReadoutMask,
                                     t < rounds_ ? kCheckCode : kDataCode});
  }
  sent_[type] += rounds_ + 1;
  sent_[1 - type] += rounds_;

  // start
  bool started = false;
  apb(true, kRegCtrl, kCtrlReadoutEn | kCtrlStart, [&](uint32_t, bool slverr) {
    started = true;
    start_cycle_ = apb_cycle_;
    if (slverr) error("start ends with pslverr");
  });
  running_ = true;
  run_until([&] { return started; }, 100, "start");

  // the run, with STATUS read every 500 cycles
  uint64_t limit = uint64_t(kRoundPeriod) * (rounds_ + 2) + 200000;
  bool stopped = false;
  uint32_t status = 0;
  uint64_t next_poll = now_ + 500;
  run_until(
      [&] {
        if (!stopped && now_ >= next_poll && apb_phase_ == 0 && apb_queue_.empty()) {
          next_poll = now_ + 500;
          apb(false, kRegStatus, 0, [&](uint32_t rdata, bool) {
            status = rdata;
            stopped = (rdata & 3) == 0;
          });
        }
        return stopped && apb_phase_ == 0;
      },
      limit, "halt of run " + std::to_string(index));
  for (int n = 0; n < 100; ++n) cycle();
  running_ = false;

  // halt and outcome
  int cause = (status >> 4) & 7;
  uint32_t pc = (status >> 16) & 0x1FFF;
  if (cause != 1) error("run " + std::to_string(index) + " halts with cause " + std::to_string(cause));
  if (readouts_ != rounds_ + 1)
    error("run " + std::to_string(index) + " saw " + std::to_string(readouts_) + " readouts");
  for (int k = 0; k < 2; ++k) {
    if (beats_seen_[k] != plan_.beats[k].size())
      error(std::string(k == kTypeX ? "X-type" : "Z-type") + " beats taken " +
            std::to_string(beats_seen_[k]) + ", expected " + std::to_string(plan_.beats[k].size()));
  }
  if (!expected_events_.empty())
    error(std::to_string(expected_events_.size()) + " events missing, the first for timer " +
          std::to_string(expected_events_.front().time));

  Data group = group_mask(basis_);
  Data& frame = frame_[type == kTypeZ ? 0 : 1];
  bool branch = parity(data_measured_ & group) ^ parity(frame & group);
  if (outcome_events_.size() != 1) {
    error("run " + std::to_string(index) + " places " + std::to_string(outcome_events_.size()) +
          " outcome events");
  } else {
    int seen = outcome_events_[0].code & 1;
    if (seen != int(branch))
      error("run " + std::to_string(index) + ": outcome event " + std::to_string(seen) +
            ", the group parity of the data and the frame gives " + std::to_string(branch));
    if (pc != (seen ? kHaltOne : kHaltZero))
      error("run " + std::to_string(index) + " halts at PC " + std::to_string(pc) + " after outcome " +
            std::to_string(seen));

    // the logical check needs the model to decode both types correctly
    Decode own = decode_run(plan_.beats[type]);
    Decode other = decode_run(plan_.beats[1 - type]);
    bool model_outcome = parity(data_measured_ & group) ^ parity(to_patch(type, own.flips) & group);
    if (own.failed || other.failed || model_outcome != e.logical) {
      ++not_checked_;
      std::string why = own.failed || other.failed ? "a window fails in the model"
                                                    : "the model decodes it to the wrong outcome";
      std::printf("note: run %d not checked, %s\n", index, why.c_str());
    } else {
      ++checked_;
      if (seen != int(e.logical))
        error("run " + std::to_string(index) + ": logical outcome " + std::to_string(seen) +
              ", prepared " + std::to_string(e.logical) + " (" + std::to_string(e.error_count) +
              " faults)");
    }

    // The last record makes the frame current two cycles later, then SYNC, BRANCH, two bubbles
    // when taken and the asap EVENT, whose time is at least the cursor at the data round.
    int64_t outcome_time = int64_t(outcome_events_[0].time);
    int64_t event_issue = timer(last_record_) + 2 + 1 + (seen ? 3 : 1);
    int64_t want_time = std::max(event_issue + 4, int64_t(kRoundPeriod) * (rounds_ + 1));
    if (outcome_time != want_time)
      error("run " + std::to_string(index) + ": outcome event at timer " + std::to_string(outcome_time) +
            ", expected " + std::to_string(want_time) + " from the last record at timer " +
            std::to_string(timer(last_record_)));
    uint32_t halt_time = read(kRegHaltTimeLo);
    if (int64_t(halt_time) != event_issue + 1)
      error("run " + std::to_string(index) + ": HALT_TIME_LO reads " + std::to_string(halt_time) +
            ", expected " + std::to_string(event_issue + 1));
    std::printf("run %d: basis %s, %d rounds, %d faults, frame weights X %zu Z %zu, prepared %d, "
                "outcome %d at timer %lld, last record at timer %lld\n",
                index, basis_ == kBasisZ ? "Z" : "X", rounds_, e.error_count, frame_[0].count(),
                frame_[1].count(), int(e.logical), seen, static_cast<long long>(outcome_time),
                static_cast<long long>(timer(last_record_)));
  }
  check_after_run(index);
}

void Bench::check_after_run(int index) {
  std::string run = "run " + std::to_string(index) + ": ";
  uint32_t status = read(kRegStatus);
  bool current = status >> 8 & 1;
  bool invalid = status >> 9 & 1;
  if (!current) error(run + "STATUS.FRAME_CURRENT is clear after the run");
  if (invalid != record_failed_)
    error(run + "STATUS.FRAME_INVALID is " + std::to_string(invalid) + " after " +
          (record_failed_ ? "a failed record" : "no failed record"));

  // frames against the records taken
  for (int f = 0; f < 2; ++f) {
    const char* name = f == 0 ? "FRAME_X" : "FRAME_Z";
    for (int k = 0; k < 6; ++k) {
      uint32_t want = 0;
      for (int b = 0; b < 32; ++b)
        if (32 * k + b < kData && frame_[f][32 * k + b]) want |= 1u << b;
      uint32_t seen = read((f == 0 ? kRegFrameX : kRegFrameZ) + 4 * k);
      if (seen != want)
        error(run + name + std::to_string(k) + " reads " + hex(seen) + ", the records give " + hex(want));
    }
  }

  for (int k = 0; k < 2; ++k) {
    uint32_t sent = read(kRegSentX + 8 * k);
    uint32_t covered = read(kRegSentX + 8 * k + 4);
    const char* name = k == kTypeX ? "X" : "Z";
    if (sent != uint32_t(sent_[k]))
      error(run + "SENT_" + name + " reads " + std::to_string(sent) + ", expected " +
            std::to_string(sent_[k]));
    if (covered != uint32_t(sent_[k]))
      error(run + "COVERED_" + name + " reads " + std::to_string(covered) + ", expected " +
            std::to_string(sent_[k]));
  }
  for (int c = 0; c < kCounters; ++c) {
    uint32_t seen = read(kRegCounters + 4 * c);
    if (seen != uint32_t(counts_[c]))
      error(run + kCounterNames[c] + " reads " + std::to_string(seen) + ", expected " +
            std::to_string(counts_[c]));
  }
  if (iq_taken_ != counts_[kCntIq])
    error(run + std::to_string(iq_taken_) + " IQ beats taken of " + std::to_string(counts_[kCntIq]));
  for (int k = 0; k < 2; ++k) {
    if (decoder_model_[k].pending_records())
      error(run + std::to_string(decoder_model_[k].pending_records()) + " decoder records missing");
  }
}

void Bench::run() {
  configure();
  for (int index = 0; index < runs_; ++index) one_run(index);
}

bool Bench::finish() {
  std::printf("figure: runs checked %d, not checked %d\n", checked_, not_checked_);
  return errors_.empty();
}

// a case with a run whose logical outcome the model cannot vouch for is not a pass
int run_case(const Case& c) {
  std::printf("test: %s\n", c.line().c_str());
  if (c.name != "memory") {
    std::printf("FAIL %s: no such test\n", c.line().c_str());
    return kFail;
  }
  try {
    Bench bench(c);
    std::string first;
    try {
      bench.run();
    } catch (const Failure& failure) {
      std::printf("error: %s\n", failure.what());
      first = failure.what();
    }
    bool pass = bench.finish() && first.empty();
    Verdict verdict = !pass ? kFail : bench.fully_checked() ? kPass : kNotChecked;
    std::printf("%s %s\n", verdict == kPass ? "PASS" : verdict == kFail ? "FAIL" : "NOT CHECKED",
                c.line().c_str());
    return verdict;
  } catch (const std::exception& failure) {
    std::printf("error: %s\nFAIL %s\n", failure.what(), c.line().c_str());
    return kFail;
  }
}

void report_line(const std::string& text, bool pass) {
  bool keep = text.rfind("figure: ", 0) == 0 || text.rfind("run ", 0) == 0 ||
              text.rfind("note: ", 0) == 0 || (!pass && text.rfind("error: ", 0) == 0);
  if (keep) std::printf("  %s\n", text.c_str());
}

// the run lines of a case's log ahead of its verdict
Verdict report(const sar_cases::Finished& done) {
  int code = WIFEXITED(done.status) && !done.timed_out ? WEXITSTATUS(done.status) : kFail;
  Verdict verdict = code == kPass || code == kNotChecked ? Verdict(code) : kFail;
  std::ifstream result(done.log);
  std::string text;
  while (std::getline(result, text)) report_line(text, verdict == kPass);
  if (done.timed_out) {
    std::printf("FAIL %s: no result after %d s, log %s\n", done.test.line().c_str(), done.timeout,
                done.log.c_str());
  } else {
    std::printf("%s %s (log %s)\n",
                verdict == kPass ? "PASS" : verdict == kNotChecked ? "NOT CHECKED" : "FAIL",
                done.test.line().c_str(), done.log.c_str());
  }
  std::fflush(stdout);
  return verdict;
}

void usage() {
  std::printf("usage: sim --list FILE [--jobs N] [--logs DIR] [KEY=VALUE ...]\n"
              "       sim --test memory [--seed N] [KEY=VALUE ...]\n");
}

}  // namespace

int main(int argc, char** argv) {
  sar_cases::Command command;
  command.test = "memory";
  if (!sar_cases::parse_command(argc, argv, &command) || command.names) {
    usage();
    return 2;
  }
  if (!command.list.empty()) {
    sar_cases::Runner runner;
    runner.label = "rfs system";
    runner.timeout = 0;
    runner.count_unchecked = true;
    runner.run = run_case;
    runner.report = report;
    return sar_cases::run_list(runner, command);
  }
  Case c;
  c.name = command.test;
  c.seed = command.seed;
  sar_cases::add_extra(command.extra, &c);
  return run_case(c);
}

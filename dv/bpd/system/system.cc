#include <sys/wait.h>

#include <cstdio>
#include <deque>
#include <fstream>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "../../common/case_runner.h"
#include "../../common/verilated_top.h"
#include "Vtb_bpd_pair.h"
#include "experiment.h"
#include "verilated.h"

using namespace bpd_system;
using sar_cases::Case;
using sar_cases::Failure;
using sar_cases::kFail;
using sar_cases::kNotChecked;
using sar_cases::kPass;
using sar_cases::Verdict;

namespace {

constexpr int kResetCycles = 8;
constexpr uint64_t kDrainLimit = 200000;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

struct Access {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  std::function<void(uint32_t rdata, bool error)> done;
};

struct Due {
  uint64_t cycle = 0;
  Beat beat{};
};

// one decoder of the pair with its model, its stream source and its APB master
struct Side {
  explicit Side(int type) : type(type), model(type) {}

  int type;
  bpd::Model model;
  std::deque<Due> beats;
  std::deque<Access> apb_queue;
  Access apb_current;
  int apb_phase = 0;
  bool record_ready = true;
  bool valid_before = false;
  uint64_t valid_mismatch_at = ~uint64_t(0);
  RunTally seen;
  RunTally expected;
};

// the pins of one side, so that both sides share the driver code
struct Pins {
  CData* s_tvalid;
  CData* s_tready;
  VlWide<4>* s_tdata;
  CData* m_tvalid;
  CData* m_tready;
  VlWide<8>* m_tdata;
  CData* m_tlast;
  CData* psel;
  CData* penable;
  CData* pwrite;
  SData* paddr;
  IData* pwdata;
  CData* pstrb;
  CData* pprot;
  IData* prdata;
  CData* pready;
  CData* pslverr;
};

class Bench {
 public:
  explicit Bench(const Case& c)
      : top_({}, c.seed, "SAR_COVERAGE_DIR"),
        sampler_(c.seed),
        rng_(c.seed ^ 0x4250445359535445ull),
        runs_(static_cast<int>(c.integer("runs", 2))),
        rounds_(static_cast<int>(c.integer("rounds", 40))),
        period_(static_cast<int>(c.integer("period", 575))),
        rates_(bpd::ErrorRates::uniform(c.real("p", 0.002))),
        stall_(c.real("stall", 0.0)),
        trace_(c.integer("trace", 0) != 0),
        sides_{Side(bpd::kCheckX), Side(bpd::kCheckZ)},
        masks_(logical_masks()) {
    if (rounds_ < 1) throw Failure("rounds must be at least 1");
    if (period_ < 1) throw Failure("period must be at least 1");
    auto& p = top_.pins();
    pins_[0] = Pins{&p.x_s_axis_tvalid, &p.x_s_axis_tready, &p.x_s_axis_tdata, &p.x_m_axis_tvalid,
                    &p.x_m_axis_tready, &p.x_m_axis_tdata,  &p.x_m_axis_tlast, &p.x_psel,
                    &p.x_penable,       &p.x_pwrite,        &p.x_paddr,        &p.x_pwdata,
                    &p.x_pstrb,         &p.x_pprot,         &p.x_prdata,       &p.x_pready,
                    &p.x_pslverr};
    pins_[1] = Pins{&p.z_s_axis_tvalid, &p.z_s_axis_tready, &p.z_s_axis_tdata, &p.z_m_axis_tvalid,
                    &p.z_m_axis_tready, &p.z_m_axis_tdata,  &p.z_m_axis_tlast, &p.z_psel,
                    &p.z_penable,       &p.z_pwrite,        &p.z_paddr,        &p.z_pwdata,
                    &p.z_pstrb,         &p.z_pprot,         &p.z_prdata,       &p.z_pready,
                    &p.z_pslverr};
    top_.pins().eval();
  }

  void run();
  bool finish();
  bool fully_checked() const { return not_checked_ == 0; }

 private:
  const char* name(int type) const { return type == bpd::kCheckX ? "X-type" : "Z-type"; }
  void cycle();
  void drive(int type);
  void observe(int type);
  void run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  void error(const std::string& text);
  void write(int type, uint32_t addr, uint32_t data);
  void read_check(int type, uint32_t addr, uint32_t want, const std::string& what);
  void configure();
  void one_run(int index);
  void check_counters();

  sar_cases::VerilatedTop<Vtb_bpd_pair> top_;
  bpd::Sampler sampler_;
  std::mt19937_64 rng_;
  int runs_;
  int rounds_;
  int period_;
  bpd::ErrorRates rates_;
  double stall_;
  bool trace_;
  Side sides_[kTypes];
  Pins pins_[kTypes];
  std::array<std::vector<Mask>, kTypes> masks_;

  uint64_t now_ = 0;
  bool rst_n_ = false;
  std::vector<std::string> errors_;
  int checked_ = 0;
  int not_checked_ = 0;
  int logical_errors_ = 0;
};

void Bench::error(const std::string& text) {
  std::string line = "cycle " + std::to_string(now_) + ": " + text;
  std::printf("error: %s\n", line.c_str());
  errors_.push_back(line);
  if (errors_.size() > 40) throw Failure("too many errors");
}

void Bench::drive(int type) {
  Side& s = sides_[type];
  Pins& p = pins_[type];
  bool valid = rst_n_ && !s.beats.empty() && s.beats.front().cycle <= now_;
  *p.s_tvalid = valid;
  for (int w = 0; w < 4; ++w) (*p.s_tdata)[w] = valid ? s.beats.front().beat[w] : 0;

  s.record_ready =
      stall_ <= 0.0 || std::uniform_real_distribution<double>(0.0, 1.0)(rng_) >= stall_;
  *p.m_tready = s.record_ready;

  if (s.apb_phase == 0 && !s.apb_queue.empty() && rst_n_) {
    s.apb_current = s.apb_queue.front();
    s.apb_queue.pop_front();
    s.apb_phase = 1;
  }
  *p.psel = s.apb_phase != 0;
  *p.penable = s.apb_phase == 2;
  *p.pwrite = s.apb_current.write;
  *p.paddr = static_cast<SData>(s.apb_current.addr);
  *p.pwdata = s.apb_current.write ? s.apb_current.data : 0;
  *p.pstrb = s.apb_current.write ? 0xF : 0;
  *p.pprot = 0;
}

// compares the pins after the settle and reports the cycle's transfers to the model
void Bench::observe(int type) {
  Side& s = sides_[type];
  Pins& p = pins_[type];
  if (!rst_n_) return;

  if (*p.s_tvalid && *p.s_tready) {
    s.model.beat(now_, s.beats.front().beat);
    s.beats.pop_front();
  }

  auto want = s.model.next_record();
  bool want_valid = want && want->valid_cycle <= now_;
  bool valid = *p.m_tvalid;
  if (valid != want_valid && s.valid_mismatch_at == ~uint64_t(0)) {
    s.valid_mismatch_at = now_;
    std::string expected =
        want ? "valid from cycle " + std::to_string(want->valid_cycle) : "no record due";
    error(std::string(name(type)) + " m_axis_tvalid is " + std::to_string(valid) +
          ", the model has " + expected);
  }
  if (valid == want_valid) s.valid_mismatch_at = ~uint64_t(0);

  if (valid && s.record_ready) {
    bpd::Words words{};
    for (int w = 0; w < 8; ++w) words[w] = (*p.m_tdata)[w];
    Record seen = Record::unpack(words);
    if (!want) {
      error(std::string(name(type)) + " record taken with none due");
    } else {
      bpd::Words expected = want->record.pack();
      if (words != expected || bool(*p.m_tlast) != want->record.last) {
        std::string text = std::string(name(type)) + " record of round " +
                           std::to_string(seen.first) + " differs from the model:";
        for (int w = 7; w >= 0; --w) text += " " + hex(words[w]);
        text += ", expected";
        for (int w = 7; w >= 0; --w) text += " " + hex(expected[w]);
        error(text);
      }
      s.expected.add(want->record, masks_[type]);
      s.model.record_taken(now_);
    }
    s.seen.add(seen, masks_[type]);
    if (trace_) {
      std::printf(
          "cycle %llu: %s record round %u rounds %d failed %d cause %d leg %d iteration %d "
          "observables %s\n",
          static_cast<unsigned long long>(now_), name(type), seen.first, seen.rounds,
          int(seen.failed), seen.cause, seen.leg, seen.iteration, hex(seen.observables).c_str());
    }
  }
  if (!s.model.fault().empty() && errors_.empty())
    error(std::string(name(type)) + " model: " + s.model.fault());
}

void Bench::cycle() {
  auto& top = top_.pins();
  top.rst_n = rst_n_;
  for (int type = 0; type < kTypes; ++type) drive(type);
  top.clk = 0;
  top.eval();

  for (int type = 0; type < kTypes; ++type) observe(type);

  // APB completions, reported to the model in the cycle of the access phase
  std::function<void()> after[kTypes];
  for (int type = 0; type < kTypes; ++type) {
    Side& s = sides_[type];
    Pins& p = pins_[type];
    if (s.apb_phase == 2 && *p.pready) {
      uint32_t rdata = *p.prdata;
      bool slverr = *p.pslverr;
      Access access = s.apb_current;
      if (access.write) s.model.apb_write(now_, access.addr, access.data, 0xF);
      after[type] = [access, rdata, slverr] {
        if (access.done) access.done(rdata, slverr);
      };
    }
  }

  top_.clock();
  ++now_;
  for (int type = 0; type < kTypes; ++type) {
    Side& s = sides_[type];
    if (s.apb_phase == 1) {
      s.apb_phase = 2;
    } else if (after[type]) {
      s.apb_phase = 0;
      after[type]();
    }
  }
  if (top_.errored()) throw Failure("the simulation stopped on an assertion or $finish");
}

void Bench::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t end = now_ + limit;
  while (!done()) {
    if (now_ >= end) throw Failure("no " + what + " within " + std::to_string(limit) + " cycles");
    cycle();
  }
}

void Bench::write(int type, uint32_t addr, uint32_t data) {
  bool finished = false;
  Access access;
  access.write = true;
  access.addr = addr;
  access.data = data;
  access.done = [this, &finished, type, addr](uint32_t, bool slverr) {
    finished = true;
    if (slverr) error(std::string(name(type)) + " write of " + hex(addr) + " ends with pslverr");
  };
  sides_[type].apb_queue.push_back(access);
  run_until([&] { return finished; }, 1000, "APB write of " + hex(addr));
}

void Bench::read_check(int type, uint32_t addr, uint32_t want, const std::string& what) {
  bool finished = false;
  Access access;
  access.addr = addr;
  access.done = [&, type, addr, want, what](uint32_t rdata, bool slverr) {
    finished = true;
    if (slverr) error(std::string(name(type)) + " read of " + hex(addr) + " ends with pslverr");
    if (rdata != want)
      error(std::string(name(type)) + " " + what + " reads " + hex(rdata) + ", expected " +
            hex(want));
  };
  sides_[type].apb_queue.push_back(access);
  run_until([&] { return finished; }, 1000, "APB read of " + hex(addr));
}

// reset, then the observable masks of both decoders
void Bench::configure() {
  rst_n_ = false;
  for (Side& s : sides_) s.model.reset();
  for (int n = 0; n < kResetCycles; ++n) cycle();
  rst_n_ = true;

  for (int type = 0; type < kTypes; ++type) {
    read_check(type, kRegId, kIdValue, "ID");
    for (int j = 0; j < bpd::kObservables; ++j)
      for (int w = 0; w < 5; ++w)
        write(type, kRegObs + 0x20 * j + 4 * w, mask_word(masks_[type][j], w));
    for (int j : {0, 5, 11})
      for (int w = 0; w < 5; ++w)
        read_check(type, kRegObs + 0x20 * j + 4 * w, mask_word(masks_[type][j], w),
                   "mask " + std::to_string(j) + " word " + std::to_string(w));
  }
}

void Bench::one_run(int index) {
  RunPlan plan = plan_run(&sampler_, rounds_, rates_);
  uint64_t start = now_ + 1;
  for (int type = 0; type < kTypes; ++type) {
    Side& s = sides_[type];
    s.seen = RunTally();
    s.expected = RunTally();
    for (size_t t = 0; t < plan.beats[type].size(); ++t)
      s.beats.push_back(Due{start + uint64_t(period_) * t, plan.beats[type][t]});
  }

  uint64_t limit = uint64_t(period_) * (rounds_ + 1) + kDrainLimit;
  run_until(
      [&] {
        for (const Side& s : sides_)
          if (!s.seen.closed || !s.beats.empty() || s.model.backlog() != 0) return false;
        return true;
      },
      limit, "last record of run " + std::to_string(index));

  std::string line = "run " + std::to_string(index) + ":";
  for (int type = 0; type < kTypes; ++type) {
    Side& s = sides_[type];
    for (const std::string& problem : s.seen.problems)
      error(std::string(name(type)) + " " + problem);
    const bpd::History& truth = plan.errors.seen_by(type);
    Judgement j = judge(type, truth, s.seen, s.expected, masks_[type]);
    if (!j.checked) {
      ++not_checked_;
      std::printf("note: run %d %s not checked, %s\n", index, name(type), j.note.c_str());
    } else if (!j.correct) {
      ++logical_errors_;
      error("run " + std::to_string(index) + " " + name(type) + ": " + j.note);
    } else {
      ++checked_;
    }
    int faults = 0;
    for (const auto& round : truth.data) faults += int(round.count());
    for (const auto& round : truth.meas) faults += int(round.count());
    line += std::string(" ") + name(type) + " " + std::to_string(faults) + " faults, " +
            std::to_string(s.seen.records) + " records, " + std::to_string(s.seen.failed) +
            " failed, observables " + hex(s.seen.observables) + ";";
  }
  std::printf("%s\n", line.c_str());
}

void Bench::check_counters() {
  for (int type = 0; type < kTypes; ++type) {
    for (uint32_t addr :
         {kRegCntWindows, kRegCntConverged, kRegCntFailed, kRegCntSeqErr, kRegCntBeats}) {
      // idle reads: the model has seen every transfer before the access phase
      run_until([&] { return sides_[type].apb_phase == 0 && sides_[type].apb_queue.empty(); }, 100,
                "idle APB");
      for (int n = 0; n < 4; ++n) cycle();
      bool ignored = false;
      uint32_t want = sides_[type].model.apb_read(now_ + 1, addr, &ignored);
      read_check(type, addr, want, "counter at " + hex(addr));
    }
  }
}

void Bench::run() {
  configure();
  for (int index = 0; index < runs_; ++index) one_run(index);
  check_counters();
}

bool Bench::finish() {
  std::printf("figure: runs checked %d, not checked %d, logical errors %d (over both types)\n",
              checked_, not_checked_, logical_errors_);
  return errors_.empty();
}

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
    std::printf("%s %s\n",
                verdict == kPass   ? "PASS"
                : verdict == kFail ? "FAIL"
                                   : "NOT CHECKED",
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
                verdict == kPass         ? "PASS"
                : verdict == kNotChecked ? "NOT CHECKED"
                                         : "FAIL",
                done.test.line().c_str(), done.log.c_str());
  }
  std::fflush(stdout);
  return verdict;
}

void usage() {
  std::printf(
      "usage: sim --list FILE [--jobs N] [--logs DIR] [KEY=VALUE ...]\n"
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
    runner.label = "bpd system";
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

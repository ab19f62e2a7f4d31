#include <algorithm>
#include <cmath>
#include <cstdio>

#include "../sampler/sar_bpd_sampler.h"
#include "bench.h"

namespace bpd_top {
namespace {

using bpd::Params;

constexpr uint64_t kDrainLimit = 400000;

// windows of a run whose final flag is on round f
int windows_of(int f) { return f < 24 ? 1 : (f - 12) / 12 + 1; }

// records of a run cut after round last without a final flag
int records_of_broken(int last) { return (last >= 23 ? (last - 23) / 12 + 1 : 0) + 1; }

uint64_t period_of(Bench& b, uint64_t fallback) {
  return static_cast<uint64_t>(b.test.integer("period", static_cast<int64_t>(fallback)));
}

void exact_timing(Bench& b) {
  b.sink.set_ready_chance(1.0);
  b.sink.set_stalls(0, 1);
  b.source.set_gaps(0, 1);
}

void finish_case(Bench& b, const std::string& when) {
  b.drain(kDrainLimit, "the last record");
  b.check_registers(when);
}

std::vector<Row> detectors_of(const std::vector<Row>& rows, int first, int rounds,
                              const Row& carry) {
  std::vector<Row> out(rounds);
  for (int k = 0; k < rounds; ++k) {
    int round = first + k;
    out[k] = rows[round] ^ (round > 0 ? rows[round - 1] : Row());
  }
  out[0] ^= carry;
  return out;
}

// random errors of both kinds in rounds from to to - 1 of a run
void scatter(Bench& b, Run& run, int from, int to, double p, bool final_run) {
  const int rounds = static_cast<int>(run.events.size());
  for (int t = from; t < to; ++t) {
    for (int q = 0; q < bpd::kDataQubits; ++q) {
      if (b.rng.chance(p)) run.data_error(kCheckType, q, t);
    }
    for (int c = 0; c < bpd::kPositions; ++c) {
      if (b.rng.chance(p) && !(final_run && t == rounds - 1)) run.meas_error(c, t);
    }
  }
}

// a run of rounds rounds whose window 0 the decoder ends as want asks
std::vector<Row> search(Bench& b, int rounds, int window_rounds, bool final_window,
                        const Params& params, const std::vector<double>& densities,
                        const std::function<bool(const bpd::Decoded&)>& want,
                        const std::string& what) {
  const int tries = static_cast<int>(b.test.integer("tries", 4000));
  for (int k = 0; k < tries; ++k) {
    Run run;
    run.events.resize(rounds);
    scatter(b, run, 0, window_rounds, densities[k % densities.size()], rounds == window_rounds);
    std::vector<Row> rows = run.rows();
    bpd::Decoded decoded =
        bpd::decode(kCheckType, detectors_of(rows, 0, window_rounds, Row()), final_window, params);
    if (want(decoded)) {
      b.note(what + ": found after " + std::to_string(k + 1) + " patterns, iteration " +
             std::to_string(decoded.global_iteration) +
             (decoded.converged ? " converged" : " not converged"));
      return rows;
    }
  }
  throw Failure("no error pattern found for " + what + " in " + std::to_string(tries) + " tries");
}

// registers

void test_registers(Bench& b) {
  struct Value {
    uint16_t addr;
    uint32_t value;
  };
  const Value resets[] = {
      {kRegId, kIdValue},          {kRegCtrl, 0x00000001},      {kRegStatus, 0x00000001},
      {kRegBudget, 0x00001900},    {kRegPrior, 0x00000C0C},     {kRegAlpha, 0x00000006},
      {kRegStrength0, 0},          {kRegIter, 0x00080810},      {kRegTable, 0x00031E05},
      {kRegTable + 4, 0x01021F04}, {kRegTable + 8, 0x01041E05}, {kRegTable + 12, 0x00021F03},
  };
  std::map<uint16_t, uint32_t> reset_value;
  for (const auto& v : resets) reset_value[v.addr] = v.value;
  for (uint16_t addr : all_registers()) {
    uint32_t want = reset_value.count(addr) ? reset_value[addr] : 0;
    uint32_t seen = b.read(addr);
    b.expect(seen == want, "reset value of " + std::to_string(addr) + ": " + std::to_string(seen) +
                               ", expected " + std::to_string(want));
  }

  // read-only and unmapped offsets
  const uint16_t read_only[] = {kRegId,        kRegStatus,      kRegCntWindows, kRegCntConverged,
                                kRegCntFailed, kRegCntBudget,   kRegCntSeqErr,  kRegCntBeats,
                                kRegLatLast,   kRegLatMax,      kRegHistIter,   kRegHistIter + 60,
                                kRegHistLat,   kRegHistLat + 60};
  for (uint16_t addr : read_only) {
    bool error = false;
    b.write(addr, 0xFFFFFFFF, 0xF, &error);
    b.expect(error, "write to read-only " + std::to_string(addr) + " gave no pslverr");
    b.read(addr);
  }
  const uint16_t unmapped[] = {0x058, 0x05C, 0x07C, 0x114, 0x118, 0x11C,
                               0x134, 0x27C, 0x280, 0x400, 0xFFC};
  for (uint16_t addr : unmapped) {
    bool error = false;
    b.write(addr, 0xFFFFFFFF, 0xF, &error);
    b.expect(error, "write to unmapped " + std::to_string(addr) + " gave no pslverr");
    uint32_t value = b.read(addr, &error);
    b.expect(error && value == 0, "read of unmapped " + std::to_string(addr));
  }

  // paddr[1:0] and pprot are ignored
  b.expect(b.read(kRegPrior | 3) == 0xC0C, "PRIOR read at offset 0x013");
  b.write_ok(kRegAlpha | 2, 5, "ALPHA at offset 0x016");
  b.expect(b.read(kRegAlpha) == 5, "ALPHA after a write at offset 0x016");

  // strobes and minimums
  b.write(kRegPrior, 0x00001F3A, 0x1);
  b.expect(b.read(kRegPrior) == 0xC3A, "PRIOR after a byte 0 write");
  b.write(kRegPrior, 0, 0x0);
  b.expect(b.read(kRegPrior) == 0xC3A, "PRIOR after a write without strobes");
  b.write(kRegAlpha, 0, 0xE);
  b.expect(b.read(kRegAlpha) == 5, "ALPHA after a write to bytes it does not have");
  b.write(kRegBudget, 0, 0x2);
  b.expect(b.read(kRegBudget) == 16, "BUDGET 0x0000 after the strobes gives the minimum");
  b.write_ok(kRegBudget, 5, "BUDGET");
  b.expect(b.read(kRegBudget) == 16, "BUDGET below the minimum");
  b.write_ok(kRegBudget, 0x12345678, "BUDGET");
  b.expect(b.read(kRegBudget) == 0x5678, "BUDGET upper bits");
  b.write_ok(kRegIter, 0, "ITER");
  b.expect(b.read(kRegIter) == 0x00010101, "ITER minimums");
  b.write_ok(kRegIter, 0xFFFFFFFF, "ITER");
  b.expect(b.read(kRegIter) == 0x000F3F3F, "ITER fields");
  b.write(kRegIter, 0, 0x4);
  b.expect(b.read(kRegIter) == 0x00013F3F, "ITER LEGS 0 through byte 2 alone");
  b.write(kRegIter, 0, 0x3);
  b.expect(b.read(kRegIter) == 0x00010101, "ITER T0 and T 0 through bytes 0 and 1");

  // fields that are not listed read zero
  const Value masks[] = {
      {kRegPrior, 0x3F3F},
      {kRegAlpha, 0xF},
      {kRegStrength0, 0x1F},
      {kRegTable, 0x1F1F1F1F},
      {kRegTable + 12, 0x1F1F1F1F},
      {kRegIrqEnable, 0xF},
      {kRegObsMask, 0xFFFFFFFF},
      {kRegObsMask + 16, 0xFFFF},
      {kRegObsMask + 11 * kObsStride + 16, 0xFFFF},
  };
  for (const auto& v : masks) {
    b.write_ok(v.addr, 0xFFFFFFFF, "all ones");
    uint32_t seen = b.read(v.addr);
    b.expect(seen == v.value,
             "all ones to " + std::to_string(v.addr) + " read " + std::to_string(seen));
  }
  b.write_ok(kRegCtrl, 0xFFFFFFFD, "CTRL");
  b.expect(b.read(kRegCtrl) == 0xFF01, "CTRL fields");
  b.write_ok(kRegIrqEnable, 0, "IRQ_ENABLE");
  b.write_ok(kRegCtrl, kCtrlEnable, "CTRL");
  b.set_params(Params{});

  // events for every counter and interrupt
  exact_timing(b);
  b.write_ok(kRegIrqEnable, kIrqRecord | kIrqFailed | kIrqBudget | kIrqSeq, "IRQ_ENABLE");
  Run good;
  good.events.resize(30);
  good.data_error(kCheckType, 17, 4);
  good.meas_error(40, 20);
  uint64_t at = b.send(good.rows(), 0, true, b.now() + 10, 20);
  b.round(at + 40, 5, Row(), false);  // a sequence error between runs
  b.drain(kDrainLimit, "the first run");
  uint32_t status = b.read(kRegIrqStatus);
  b.expect(status == (kIrqRecord | kIrqSeq),
           "IRQ_STATUS after converged records and a "
           "sequence error: " +
               std::to_string(status));
  b.write_ok(kRegIrqStatus, kIrqSeq, "IRQ_STATUS");
  b.expect(b.read(kRegIrqStatus) == kIrqRecord, "IRQ_STATUS after W1C of SEQ");
  b.write_ok(kRegBudget, 16, "BUDGET");
  b.send(good.rows(), 0, true, b.now() + 10, 20);
  b.drain(kDrainLimit, "the budget run");
  b.expect(b.read(kRegIrqStatus) == (kIrqRecord | kIrqFailed | kIrqBudget),
           "IRQ_STATUS after budget failures");
  b.write_ok(kRegIrqEnable, kIrqBudget, "IRQ_ENABLE");
  b.write_ok(kRegIrqStatus, kIrqBudget, "IRQ_STATUS");
  b.write_ok(kRegBudget, 0x1900, "BUDGET");
  b.check_registers("after the first runs");

  // a record taken in cycle x updates the counters at the end of x + 1, where a counter read,
  // a W1C and a CLEAR are aimed
  for (int aim = 0; aim < 3; ++aim) {
    b.write_ok(kRegIrqStatus, 0xF, "IRQ_STATUS");
    b.sink.hold(true);
    Run one;
    one.events.resize(1);
    one.data_error(kCheckType, 3 + aim, 0);
    b.send(one.rows(), 0, true, b.now() + 5, 1);
    b.run_until([&] { return b.next() && b.now() > b.next()->valid_cycle; }, 20000, "a record");
    uint64_t x = b.now() + 3;
    b.sink.hold_until(x);
    b.sink.hold(false);
    uint32_t before = b.read(kRegCntWindows);
    ApbAccess access;
    access.at = x;
    uint32_t value = 0;
    uint64_t done_at = 0;
    access.done = [&](uint32_t rdata, bool, uint64_t cycle) {
      value = rdata;
      done_at = cycle;
    };
    if (aim == 0) {
      access.addr = kRegCntWindows;
    } else if (aim == 1) {
      access.write = true;
      access.addr = kRegIrqStatus;
      access.data = kIrqRecord;
    } else {
      access.write = true;
      access.addr = kRegCtrl;
      access.data = kCtrlEnable | kCtrlClear;
    }
    b.apb.push(access);
    b.run_until([&] { return done_at != 0; }, 200, "the aimed access");
    b.expect(!b.taken.empty() && b.taken.back().cycle == x, "record not taken in the aimed cycle");
    b.expect(done_at == x + 1, "aimed access not in the update cycle");
    if (aim == 0) b.expect(value == before, "counter read in its update cycle shows the update");
    if (aim == 1) {
      b.expect(b.read(kRegIrqStatus) & kIrqRecord, "RECORD cleared in the cycle it was set");
    }
    if (aim == 2) {
      b.expect(b.read(kRegCntWindows) == 0, "CLEAR in the update cycle: the update must be lost");
    }
    b.check_registers("aim " + std::to_string(aim));
  }
}

// histograms under both shifts, clears between runs

void test_counters(Bench& b) {
  bpd::Sampler sampler(b.rng.next());
  const double p = b.test.real("p", 0.004);
  const uint32_t settings[][2] = {{0, 0}, {4, 1}, {9, 3}, {15, 15}};
  for (const auto& s : settings) {
    b.write_ok(kRegCtrl, kCtrlEnable | kCtrlClear | s[0] << kCtrlLatShift | s[1] << kCtrlIterShift,
               "CTRL");
    int rounds = static_cast<int>(b.rng.range(30, 70));
    auto rows = bpd::measurements(kCheckType, sampler.sample(rounds, bpd::ErrorRates::uniform(p)));
    b.send(rows, 0, true, b.now() + 10, period_of(b, 60));
    b.drain(kDrainLimit, "a run");
    b.check_registers("LAT_SHIFT " + std::to_string(s[0]) + ", ITER_SHIFT " + std::to_string(s[1]));
  }
}

// single errors of every variable at the window edges

void test_single_errors(Bench& b) {
  const bool meas = b.test.text("kind", "data") == "meas";
  const int per_round = static_cast<int>(b.test.integer("per_round", 4));
  const int count = meas ? bpd::kPositions : bpd::kDataQubits;

  // every variable in a round 12j (window rounds 0 and 12) and 12j + 11 (rounds 11 and 23)
  std::vector<std::deque<int>> pending(2);
  for (int v = 0; v < count; ++v) {
    pending[0].push_back(v);
    pending[1].push_back((v * 7 + 3) % count);
  }
  std::vector<std::pair<int, std::vector<int>>> placed;  // round, variables
  int block = 0;
  while (!pending[0].empty() || !pending[1].empty()) {
    for (int phase = 0; phase < 2; ++phase) {
      std::vector<int> chosen;
      std::vector<bool> used(bpd::kPositions, false);
      std::deque<int> rest;
      while (!pending[phase].empty()) {
        int v = pending[phase].front();
        pending[phase].pop_front();
        std::vector<int> checks;
        if (meas) {
          checks = {v};
        } else {
          auto three = checks_of_qubit(kCheckType, v);
          checks.assign(three.begin(), three.end());
        }
        bool free = static_cast<int>(chosen.size()) < per_round;
        for (int c : checks) free = free && !used[c];
        if (free) {
          for (int c : checks) used[c] = true;
          chosen.push_back(v);
        } else {
          rest.push_back(v);
        }
      }
      pending[phase] = rest;
      placed.push_back({12 * block + (phase ? 11 : 0), chosen});
    }
    ++block;
  }

  // one run with one more window, final, and data errors in its last round
  const int rounds = 12 * block + 24;
  Run run;
  run.events.resize(rounds);
  Mask injected;
  for (const auto& [round, variables] : placed) {
    for (int v : variables) {
      if (meas) {
        run.meas_error(v, round);
      } else {
        run.data_error(kCheckType, v, round);
        injected.flip(v);
      }
    }
  }
  if (!meas) {
    for (int q : {1, 100}) {
      run.data_error(kCheckType, q, rounds - 1);
      injected.flip(q);
    }
  }
  b.send(run.rows(), 0, true, b.now() + 10, period_of(b, 40));
  b.drain(kDrainLimit, "the run");

  // the committed flips of all windows together undo the injected data errors
  Mask total;
  int failed = 0;
  for (const auto& t : b.taken) {
    total ^= t.record.flips;
    failed += t.record.failed;
  }
  b.expect(static_cast<int>(b.taken.size()) == windows_of(rounds - 1),
           std::to_string(b.taken.size()) + " records, expected " +
               std::to_string(windows_of(rounds - 1)));
  b.expect(failed == 0, std::to_string(failed) + " windows failed on single errors");
  b.expect(total == injected, "committed flips differ from the injected errors in " +
                                  std::to_string((total ^ injected).count()) + " qubits");
  b.check_registers("end");
}

// final windows of every length

void test_final_lengths(Bench& b) {
  const uint64_t period = period_of(b, 30);
  const int last = static_cast<int>(b.test.integer("last", 35));
  uint64_t at = b.now() + 10;
  int expected = 0;
  for (int f = 0; f <= last; ++f) {
    Run run;
    run.events.resize(f + 1);
    int pick = f % 3;
    if (pick == 1) {
      run.data_error(kCheckType, static_cast<int>(b.rng.below(bpd::kDataQubits)),
                     static_cast<int>(b.rng.below(f + 1)));
    } else if (pick == 2) {
      run.data_error(kCheckType, static_cast<int>(b.rng.below(bpd::kDataQubits)), f);
      if (f > 0) {
        run.meas_error(static_cast<int>(b.rng.below(bpd::kPositions)),
                       static_cast<int>(b.rng.below(f)));
      }
    }
    at = b.send(run.rows(), 0, true, at, period) + b.rng.below(3 * period);
    expected += windows_of(f);
  }
  b.drain(kDrainLimit, "the runs");
  b.expect(static_cast<int>(b.taken.size()) == expected,
           std::to_string(b.taken.size()) + " records, expected " + std::to_string(expected));
  std::vector<bool> lengths(25, false);
  for (const auto& t : b.taken) {
    if (t.record.final_window && t.record.rounds <= 24) lengths[t.record.rounds] = true;
    if (t.record.final_window && t.record.first == 0 && t.record.rounds == 1) {
      b.expect(!t.record.failed, "the run of one round failed");
    }
  }
  for (int r = 1; r <= 24; ++r) {
    b.expect(lengths[r], "no final window of " + std::to_string(r) + " rounds");
  }
  b.check_registers("end");
}

// convergence in the first iteration, in a later leg, in the last leg, and failure on it

void test_iterations(Bench& b) {
  Params params;
  params.t0 = static_cast<int>(b.test.integer("t0", 3));
  params.t = static_cast<int>(b.test.integer("t", 3));
  params.legs = static_cast<int>(b.test.integer("legs", 4));
  const std::vector<double> densities = {0.004, 0.008, 0.015, 0.025, 0.04};
  const int last_leg = params.legs - 1;

  struct Want {
    std::string what;
    std::function<bool(const bpd::Decoded&)> test;
  };
  std::vector<Want> wants = {
      {"leg 0, a later iteration",
       [](const bpd::Decoded& d) { return d.converged && d.leg == 0 && d.iteration > 0; }},
      {"leg 1", [](const bpd::Decoded& d) { return d.converged && d.leg == 1; }},
      {"the last leg",
       [&](const bpd::Decoded& d) { return d.converged && d.leg == last_leg && last_leg > 1; }},
      {"no convergence", [](const bpd::Decoded& d) { return !d.converged; }},
      {"the first iteration of a later leg",
       [](const bpd::Decoded& d) { return d.converged && d.leg > 0 && d.iteration == 0; }},
  };
  std::vector<std::vector<Row>> runs;
  runs.push_back(std::vector<Row>(24));  // converges in iteration 0
  for (const auto& want : wants) {
    runs.push_back(search(b, 24, 24, true, params, densities, want.test, want.what));
  }

  b.set_params(params);
  uint64_t at = b.now() + 10;
  for (const auto& rows : runs) at = b.send(rows, 0, true, at, period_of(b, 20));
  b.drain(kDrainLimit, "the runs");
  b.expect(b.taken.size() == runs.size(), "one record per run");
  if (b.taken.size() == runs.size()) {
    const bpd::Record* r = &b.taken[0].record;
    b.expect(!r->failed && r->leg == 0 && r->iteration == 0, "empty window not in iteration 0");
    r = &b.taken[1].record;
    b.expect(!r->failed && r->leg == 0 && r->iteration > 0, "window 1 not in leg 0");
    r = &b.taken[2].record;
    b.expect(!r->failed && r->leg == 1, "window 2 not in leg 1");
    r = &b.taken[3].record;
    b.expect(!r->failed && r->leg == last_leg, "window 3 not in the last leg");
    r = &b.taken[4].record;
    b.expect(r->failed && r->cause == kCauseLegs, "window 4 not failed with cause legs");
    r = &b.taken[5].record;
    b.expect(!r->failed && r->leg > 0 && r->iteration == 0, "window 5 not at a leg start");
  }
  b.check_registers("end");
}

// random streams with backpressure

void test_random(Bench& b) {
  bpd::Sampler sampler(b.rng.next());
  const double p = b.test.real("p", 0.003);
  const int runs = static_cast<int>(b.test.integer("runs", 4));
  const int longest = static_cast<int>(b.test.integer("rounds", 120));
  const double breaks = b.test.real("breaks", 0.15);
  const uint64_t period = period_of(b, 60);
  uint64_t at = b.now() + 10;
  int expected = 0;
  for (int k = 0; k < runs; ++k) {
    int rounds = static_cast<int>(b.rng.range(1, longest));
    auto rows = bpd::measurements(kCheckType, sampler.sample(rounds, bpd::ErrorRates::uniform(p)));
    bool broken = k + 1 < runs && b.rng.chance(breaks);
    at = b.send(rows, 0, !broken, at, period) + b.rng.below(4 * period);
    expected += broken ? records_of_broken(rounds - 1) : windows_of(rounds - 1);
  }

  // register reads while the rounds stream
  const auto registers = all_registers();
  while (!b.source.idle()) {
    b.run(b.rng.below(400));
    b.read(registers[b.rng.below(registers.size())]);
  }
  b.drain(kDrainLimit + static_cast<uint64_t>(runs * longest) * period, "the runs");
  b.expect(static_cast<int>(b.taken.size()) == expected,
           std::to_string(b.taken.size()) + " records, expected " + std::to_string(expected));
  b.check_registers("end");
}

// a final window queued behind a late window and behind a budget failure

void test_queue_behind(Bench& b) {
  exact_timing(b);
  Params params;
  const int late = static_cast<int>(b.test.integer("late", 17));
  auto rows = search(
      b, 36, 24, false, params, {0.006, 0.01, 0.015},
      [&](const bpd::Decoded& d) { return d.converged && d.global_iteration >= late; },
      "a window converging late");
  for (int budget : {0x1900, 300}) {
    b.write_ok(kRegBudget, static_cast<uint32_t>(budget), "BUDGET");
    size_t from = b.taken.size();
    b.send(rows, 0, true, b.now() + 10, 1);
    b.drain(kDrainLimit, "the two windows");
    if (b.taken.size() != from + 2) {
      b.expect(false, "two records expected");
      continue;
    }
    const Taken& first = b.taken[from];
    const Taken& second = b.taken[from + 1];
    b.expect(second.expected.beat_cycle + 1 < first.valid_from - 2,
             "the final window was not declared before the first one ended");
    b.expect(first.record.failed == (budget == 300),
             "window 0 with BUDGET " + std::to_string(budget));
    if (budget == 300) b.expect(first.record.cause == kCauseBudget, "cause budget expected");
  }
  b.check_registers("end");
}

// back-to-back passes

void test_pass_period(Bench& b) {
  exact_timing(b);
  bpd::Sampler sampler(b.rng.next());
  const int windows = static_cast<int>(b.test.integer("windows", 10));
  const double p = b.test.real("p", 0.003);
  auto rows =
      bpd::measurements(kCheckType, sampler.sample(12 * windows + 12, bpd::ErrorRates::uniform(p)));
  b.send(rows, 0, true, b.now() + 10, 1);
  b.drain(kDrainLimit, "the run");

  // a window queued behind the previous one starts at e' + 8 = h' + 6, so its record is valid
  // 88 + 72 n cycles after the previous record
  int checked = 0;
  double longest = 0;
  Params params;
  for (size_t k = 1; k < b.taken.size(); ++k) {
    const Taken& before = b.taken[k - 1];
    const Taken& t = b.taken[k];
    if (t.record.failed || t.record.final_window || before.cycle != before.valid_from) continue;
    if (t.expected.beat_cycle + 1 > before.valid_from + 6) continue;
    int n = t.record.leg == 0 ? t.record.iteration
                              : params.t0 + (t.record.leg - 1) * params.t + t.record.iteration;
    int64_t gap = static_cast<int64_t>(t.valid_from - before.valid_from) - 88;
    b.expect(gap == 72 * n, "window " + std::to_string(k) + ": record " + std::to_string(gap + 88) +
                                " cycles after the previous one, " + "expected 88 + 72 x " +
                                std::to_string(n));
    if (n > 0) {
      longest = std::max(longest, static_cast<double>(gap) / n);
      ++checked;
    }
  }
  b.expect(checked >= windows / 2, "only " + std::to_string(checked) + " back-to-back windows");
  b.target("pass_period_full_window", longest, 72);
  b.check_registers("end");
}

// a parameter write in the start cycle, and in the cycles around it

void test_start_write(Bench& b) {
  exact_timing(b);
  const int qubit = static_cast<int>(b.test.integer("qubit", 37));
  const int observable = 3;
  const uint16_t mask_word =
      static_cast<uint16_t>(kRegObsMask + kObsStride * observable + 4 * (qubit / 32));
  const uint32_t mask_bit = 1u << (qubit % 32);
  Run one;
  one.events.resize(1);
  one.data_error(kCheckType, qubit, 0);
  const Row bits = one.rows()[0];

  // the beat taken in cycle x declares the window in x + 1, where it starts
  auto window_with_write = [&](int offset, uint16_t addr, uint32_t value) -> const Taken* {
    b.drain(kDrainLimit, "the decoder");
    b.run(20);
    uint64_t x = b.now() + 10;
    size_t from = b.taken.size();
    b.round(x, 0, bits, true);
    uint64_t written = 0;
    b.queue_write(x + offset, addr, value, [&](uint64_t cycle) { written = cycle; });
    b.drain(kDrainLimit, "the window");
    b.expect(written == x + 1 + offset, "write not completed in the aimed cycle");
    b.expect(b.beat_cycles.back() == x, "beat not taken in the aimed cycle");
    if (b.taken.size() != from + 1) {
      b.expect(false, "one record expected");
      return nullptr;
    }
    b.expect(b.taken.back().start == x + 1, "window start " + std::to_string(b.taken.back().start) +
                                                ", expected " + std::to_string(x + 1));
    return &b.taken.back();
  };

  for (int offset : {-1, 0, 1}) {
    b.write_ok(mask_word, 0, "OBS_MASK");
    const Taken* t = window_with_write(offset, mask_word, mask_bit);
    if (!t) continue;
    bool taken_new = offset < 0;
    b.expect(!t->record.failed && t->record.flips[qubit], "single error not corrected");
    b.expect(((t->record.observables >> observable) & 1) == taken_new,
             "observable mask write " + std::to_string(offset) + " cycles from the start");
    b.read(kRegStatus);
  }
  for (int offset : {-1, 0, 1}) {
    b.write_ok(kRegBudget, 0x1900, "BUDGET");
    const Taken* t = window_with_write(offset, kRegBudget, 16);
    if (!t) continue;
    bool taken_new = offset < 0;
    b.expect(t->record.failed == taken_new,
             "BUDGET write " + std::to_string(offset) + " cycles from the start");
    if (taken_new) b.expect(t->record.cause == kCauseBudget, "cause budget expected");
    b.read(kRegStatus);
  }
  b.write_ok(kRegBudget, 0x1900, "BUDGET");

  // two writes before a start, the last one counts
  b.write_ok(mask_word, mask_bit, "OBS_MASK");
  b.write_ok(mask_word, 0, "OBS_MASK");
  const Taken* t = window_with_write(-4, kRegPrior, 0x0C0C);
  if (t) b.expect(((t->record.observables >> observable) & 1) == 0, "the last write counts");
  b.check_registers("end");
}

// windows held by CTRL.ENABLE until the queue of 4 is full

void test_enable(Bench& b) {
  const uint64_t period = period_of(b, 3);
  Run one;
  one.events.resize(1);
  one.data_error(kCheckType, 11, 0);
  const auto rows = one.rows();
  b.set_ctrl(0);
  uint64_t at = b.now() + 10;
  for (int k = 0; k < 6; ++k) at = b.send(rows, 0, true, at, period);
  b.run(2000);
  b.expect(b.model.queued(b.now()) == bpd::kQueueDepth, "queue not full with ENABLE clear");
  b.expect(b.taken.empty(), "a window started with ENABLE clear");
  b.expect(!b.source.idle(), "a beat was taken with the queue full");
  b.read(kRegStatus);
  b.set_ctrl(kCtrlEnable);
  b.drain(kDrainLimit, "the held windows");
  b.expect(b.taken.size() == 6, std::to_string(b.taken.size()) + " records, expected 6");

  // index 0 with the final flag breaks a run behind three held windows, and declares a closing
  // record and a window of one round in one cycle, so five wait
  b.set_ctrl(0);
  at = b.now() + 10;
  for (int k = 0; k < 3; ++k) at = b.send(rows, 0, true, at, period);
  at = b.send(std::vector<Row>(5, rows[0]), 0, false, at, period);
  b.send(rows, 0, true, at, period);
  b.run_until([&] { return b.source.idle(); }, 2000, "the beats");
  b.run(10);
  b.expect(b.model.queued(b.now()) == bpd::kQueueDepth + 1, "five windows expected in the queue");
  b.expect(!b.model.tready(b.now()), "s_axis_tready high with five windows queued");
  b.read(kRegStatus);
  b.set_ctrl(kCtrlEnable);
  b.drain(kDrainLimit, "the five windows");
  b.expect(b.taken.size() == 11 && b.taken[9].record.cause == kCauseSequence &&
               b.taken[10].record.final_window && b.taken[10].record.rounds == 1,
           std::to_string(b.taken.size()) +
               " records, expected 11 ending in a closing record "
               "and then the window of one round");

  // a window that has started runs on when ENABLE is cleared
  Run run;
  run.events.resize(24);
  scatter(b, run, 0, 24, 0.01, true);
  b.send(run.rows(), 0, true, b.now() + 10, 1);
  b.send(rows, 0, true, b.now() + 40, 1);
  b.run_until([&] { return (b.peek(kRegStatus) & kStatusBusy) != 0; }, 10000, "a start");
  b.set_ctrl(0);
  b.run(3000);
  b.expect(b.taken.size() == 12, "the started window did not finish with ENABLE clear");
  b.set_ctrl(kCtrlEnable);
  finish_case(b, "end");
}

// budget reached in mid-pass, then the next window with no carry

void test_budget(Bench& b) {
  Params params;
  const int pass_end = 3;
  auto rows = search(
      b, 36, 24, false, params, {0.006, 0.01, 0.015},
      [&](const bpd::Decoded& d) {
        return d.converged && d.global_iteration > pass_end + 1 && d.meas.size() > 11 &&
               d.meas[11].any();
      },
      "a window with a carry converging after the budget");
  // between the decisions of passes 3 and 4
  const uint32_t budget = 72 * pass_end + 80 + 36;
  b.write_ok(kRegBudget, budget, "BUDGET");
  b.send(rows, 0, true, b.now() + 10, period_of(b, 10));
  b.drain(kDrainLimit, "the budget run");
  b.write_ok(kRegBudget, 0x1900, "BUDGET");
  b.send(rows, 0, true, b.now() + 10, period_of(b, 10));
  b.drain(kDrainLimit, "the run again");
  if (b.taken.size() != 4) {
    b.expect(false, std::to_string(b.taken.size()) + " records, expected 4");
  } else {
    b.expect(b.taken[0].record.failed && b.taken[0].record.cause == kCauseBudget,
             "window 0 under BUDGET " + std::to_string(budget));
    b.expect(!b.taken[2].record.failed && b.taken[2].carry, "window 0 with a carry");
  }
  b.check_registers("end");
}

// sequence errors, closing records and resync

void test_sequence(Bench& b) {
  const uint64_t period = period_of(b, 15);
  uint64_t at = b.now() + 10;
  Run run;
  run.events.resize(60);
  scatter(b, run, 0, 60, 0.002, false);
  const auto rows = run.rows();
  auto part = [&](int from, int to) {
    return std::vector<Row>(rows.begin() + from, rows.begin() + to);
  };
  auto stray = [&](uint32_t index, bool final_round) {
    b.round(at, index, rows[index % 60], final_round);
    at += period;
  };

  // a skipped index after window 0 closes rounds 12 to 29, then resync up to a final flag
  at = b.send(part(0, 30), 0, false, at, period);
  for (uint32_t index : {31u, 32u, 33u}) stray(index, false);
  stray(41, true);
  at = b.send(part(0, 14), 0, true, at, period);

  // index 0 breaks an open run of 10 rounds and starts the next one
  at = b.send(part(0, 10), 0, false, at, period);
  at = b.send(part(0, 26), 0, true, at, period);

  // a breaking beat with the final flag does not end the resync
  at = b.send(part(0, 16), 0, false, at, period);
  stray(3, true);
  stray(4, false);
  stray(9, true);
  at = b.send(part(0, 1), 0, true, at, period);

  // a beat other than index 0 between runs, then index 0 with the final flag
  stray(7, false);
  stray(8, false);
  at = b.send(part(0, 1), 0, true, at, period);

  // index 0 with the final flag breaks a run, a closing record and a window of one round
  at = b.send(part(0, 20), 0, false, at, period);
  at = b.send(part(0, 1), 0, true, at, period);

  // broken right after the last round of window 1
  at = b.send(part(0, 36), 0, false, at, period);
  stray(40, false);
  stray(12, true);
  b.send(part(0, 41), 0, true, at, period);

  b.drain(kDrainLimit, "the runs");
  const int expected = records_of_broken(29) + windows_of(13) + records_of_broken(9) +
                       windows_of(25) + records_of_broken(15) + 1 + 1 + records_of_broken(19) + 1 +
                       records_of_broken(35) + windows_of(40);
  b.expect(static_cast<int>(b.taken.size()) == expected,
           std::to_string(b.taken.size()) + " records, expected " + std::to_string(expected));
  int closing = 0;
  for (const auto& t : b.taken) closing += t.record.cause == kCauseSequence;
  b.expect(closing == 5, std::to_string(closing) + " closing records, expected 5");
  b.expect(b.sequence_errors.size() == 6,
           std::to_string(b.sequence_errors.size()) + " sequence errors, expected 6");
  b.check_registers("end");
}

// resync after reset and between runs, beats dropped up to the next final flag

void test_resync(Bench& b) {
  const uint64_t period = period_of(b, 15);
  Run run;
  run.events.resize(40);
  scatter(b, run, 0, 40, 0.003, true);
  const auto rows = run.rows();
  uint64_t at = b.now() + 10;

  // a run in mid-flight when the block comes out of reset
  b.expect(b.read(kRegStatus) & kStatusResync, "STATUS.RESYNC after reset");
  at = b.send(std::vector<Row>(rows.begin() + 20, rows.end()), 57, true, at, period);
  b.run_until([&] { return b.source.idle(); }, 100000, "the dropped beats");
  b.run(8);
  b.expect(!(b.read(kRegStatus) & kStatusResync), "STATUS.RESYNC after the final flag");
  at = b.send(rows, 0, true, b.now() + 5, period);

  // a resync started between runs
  b.round(at, 9, rows[9], false);
  at =
      b.send(std::vector<Row>(rows.begin() + 10, rows.begin() + 20), 10, true, at + period, period);
  at = b.send(rows, 0, true, at, period);
  b.drain(kDrainLimit, "the runs");
  b.expect(static_cast<int>(b.taken.size()) == 2 * windows_of(39),
           std::to_string(b.taken.size()) + " records");
  b.check_registers("end");
}

// parameters and strength table rewritten while rounds stream

void test_rewrite(Bench& b) {
  bpd::Sampler sampler(b.rng.next());
  const double p = b.test.real("p", 0.004);
  const int rounds = static_cast<int>(b.test.integer("rounds", 240));
  auto rows = bpd::measurements(kCheckType, sampler.sample(rounds, bpd::ErrorRates::uniform(p)));
  b.send(rows, 0, true, b.now() + 10, period_of(b, 40));
  auto draw = [&](int bits) { return static_cast<uint32_t>(b.rng.below(1u << bits)); };
  while (!b.source.idle()) {
    b.run(b.rng.below(300));
    int pick = static_cast<int>(b.rng.below(7));
    if (pick == 0) {
      b.write_ok(kRegPrior,
                 static_cast<uint32_t>(b.rng.range(2, 31)) |
                     static_cast<uint32_t>(b.rng.range(2, 31)) << 8,
                 "PRIOR");
    } else if (pick == 1) {
      b.write_ok(kRegAlpha, static_cast<uint32_t>(b.rng.range(4, 8)), "ALPHA");
    } else if (pick == 2) {
      b.write_ok(kRegStrength0, draw(5), "STRENGTH0");
    } else if (pick == 3) {
      b.write_ok(kRegIter,
                 static_cast<uint32_t>(b.rng.range(4, 20)) |
                     static_cast<uint32_t>(b.rng.range(2, 10)) << 8 |
                     static_cast<uint32_t>(b.rng.range(1, 8)) << 16,
                 "ITER");
    } else if (pick == 4) {
      b.write_ok(static_cast<uint16_t>(kRegTable + 4 * b.rng.below(4)), draw(32) & 0x1F1F1F1F,
                 "STRENGTH_TABLE");
    } else if (pick == 5) {
      b.write_ok(static_cast<uint16_t>(kRegObsMask + kObsStride * b.rng.below(12) +
                                       4 * b.rng.below(kObsWords)),
                 draw(32), "OBS_MASK");
    } else {
      b.write_ok(kRegBudget, static_cast<uint32_t>(b.rng.range(600, 6400)), "BUDGET");
    }
  }
  finish_case(b, "end");
}

// the record sink held low for longer than a window period

void test_ring_full(Bench& b) {
  bpd::Sampler sampler(b.rng.next());
  const int rounds = static_cast<int>(b.test.integer("rounds", 100));
  const uint64_t hold = static_cast<uint64_t>(b.test.integer("hold", 8000));
  auto rows =
      bpd::measurements(kCheckType, sampler.sample(rounds, bpd::ErrorRates::uniform(0.003)));
  b.sink.hold(true);
  b.send(rows, 0, true, b.now() + 10, period_of(b, 20));
  b.run_until([&] { return b.model.ring_rounds(b.now()) == bpd::kRingRounds; }, 50000,
              "a full ring");
  uint64_t low_before = b.ready_low;
  b.run(hold);
  b.expect(b.ready_low - low_before > hold / 2, "s_axis_tready did not stay low");
  b.sink.hold(false);
  b.drain(kDrainLimit, "the run");
  b.expect(b.beat_cycles.size() == static_cast<size_t>(rounds), "beats lost");
  b.expect(static_cast<int>(b.taken.size()) == windows_of(rounds - 1), "records lost");
  b.check_registers("end");
}

// reset with a window decoding, or with a record waiting and a window queued behind it, then a
// beat and an APB access in the first cycle after reset

void test_reset_mid_stream(Bench& b) {
  const int low = static_cast<int>(b.test.integer("reset_low", 3));
  const bool start_run = b.test.integer("first_index", 7) == 0;
  const bool busy = b.test.text("state", "busy") == "busy";
  bpd::Sampler sampler(b.rng.next());
  auto rows = bpd::measurements(kCheckType, sampler.sample(60, bpd::ErrorRates::uniform(0.004)));
  b.sink.hold(!busy);
  b.send(rows, 0, true, b.now() + 10, 5);
  b.run_until(
      [&] {
        uint32_t status = b.peek(kRegStatus);
        if (busy) return (status & kStatusBusy) != 0 && b.taken.size() >= 1;
        return (status & kStatusRecord) != 0 && ((status >> 16) & 7) != 0;
      },
      100000, busy ? "a window decoding" : "a record waiting with a window queued");

  b.run(5);
  if (!busy) {
    b.expect(b.next() && b.next()->valid_cycle < b.now(), "no record waiting before the reset");
  }
  const uint64_t first = b.now() + low;
  const size_t beats = b.beat_cycles.size();
  const size_t records = b.taken.size();
  b.source.clear();
  b.sink.hold(false);
  uint32_t index = start_run ? 0 : 30;
  b.round(first, index, rows[index], false);
  b.send(std::vector<Row>(rows.begin() + index + 1, rows.end()), index + 1, true, first + 1, 7);
  uint64_t read_at = 0;
  ApbAccess access;
  access.addr = kRegCntBeats;
  access.at = first - 1;
  access.in_reset = true;
  access.done = [&](uint32_t, bool, uint64_t cycle) { read_at = cycle; };
  b.apb.push(access);
  b.reset(low);
  b.drain(kDrainLimit, "the rest of the run");
  b.expect(read_at == first, "APB read did not complete in the first cycle after reset");
  b.expect(b.beat_cycles.size() > beats && b.beat_cycles[beats] == first,
           "beat not taken in the first cycle after reset");
  size_t want = records + (start_run ? static_cast<size_t>(windows_of(59)) : 0);
  b.expect(b.taken.size() == want,
           std::to_string(b.taken.size() - records) + " records after reset");

  // a run after the resync decodes normally
  b.send(rows, 0, true, b.now() + 10, 20);
  b.drain(kDrainLimit, "a run after reset");
  b.expect(b.taken.size() == want + windows_of(59), "records of the run after reset");
  b.check_registers("end");
}

// long streams at the pace of the code, one round each 575 cycles

double percentile(std::vector<uint64_t> values, double fraction) {
  if (values.empty()) return 0;
  std::sort(values.begin(), values.end());
  size_t k = static_cast<size_t>(std::ceil(fraction * values.size()));
  return static_cast<double>(values[std::min(values.size(), std::max<size_t>(k, 1)) - 1]);
}

void test_stream(Bench& b) {
  bpd::Sampler sampler(b.rng.next());
  const double p = b.test.real("p", 0.001);
  const int windows = static_cast<int>(b.test.integer("windows", 20));
  const uint64_t period = period_of(b, 575);
  const std::string label = b.test.text("label", "p" + std::to_string(p));
  const int rounds = 12 * windows + 12;
  auto rows = bpd::measurements(kCheckType, sampler.sample(rounds, bpd::ErrorRates::uniform(p)));
  b.source.set_gaps(0, 1);
  uint64_t start = b.now() + 10;
  b.send(rows, 0, true, start, period);
  b.drain(kDrainLimit + rounds * period, "the stream");

  // a beat offered in cycle start + k period must be taken before the next one is due
  uint64_t late = 0;
  for (size_t k = 0; k < b.beat_cycles.size(); ++k) {
    if (b.beat_cycles[k] >= start + (k + 1) * period) ++late;
  }
  late += static_cast<uint64_t>(rounds) - b.beat_cycles.size();
  std::vector<uint64_t> latency;
  int failed = 0;
  int budget = 0;
  double pass = 0;
  for (size_t k = 0; k < b.taken.size(); ++k) {
    const Taken& t = b.taken[k];
    latency.push_back(t.cycle - t.expected.beat_cycle);
    failed += t.record.failed;
    budget += t.record.cause == kCauseBudget;
    // a window started by its own beat is valid in a + 1 + 72 n + 82
    bool idle = k == 0 || b.taken[k - 1].cycle + 8 < t.expected.beat_cycle;
    if (!t.record.failed && !t.record.final_window && idle && t.global_iteration > 0) {
      double each =
          static_cast<double>(t.valid_from - t.expected.beat_cycle - 83) / t.global_iteration;
      pass = std::max(pass, each);
    }
  }
  b.expect(static_cast<int>(b.taken.size()) == windows_of(rounds - 1), "records lost");
  b.target(label + "_lost_rounds", static_cast<double>(late), 0);
  if (b.test.integer("budget_free", 1)) {
    b.target(label + "_budget_failures", budget, 0);
  }
  std::printf("target %s_failed_fraction: measured %g, no limit given, reported\n", label.c_str(),
              static_cast<double>(failed) / std::max<size_t>(b.taken.size(), 1));
  double tail = percentile(latency, 0.999);
  if (b.test.has("latency_limit")) {
    b.target(label + "_latency_p99.9", tail, b.test.real("latency_limit", 2300));
  } else {
    std::printf("target %s_latency_p99.9: measured %g, no limit given, reported\n", label.c_str(),
                tail);
  }
  b.target(label + "_pass_period", pass, 72);
  b.check_registers("end");
}

// counters and latencies past 2^16: beats dropped while resyncing, then a run

void test_long_count(Bench& b) {
  const int dropped = static_cast<int>(b.test.integer("dropped", 70000));
  uint64_t at = b.now() + 10;
  at = b.send(std::vector<Row>(static_cast<size_t>(dropped)), 57, false, at, 1);
  b.run_until([&] { return b.source.idle(); }, 4 * static_cast<uint64_t>(dropped),
              "the dropped beats");
  b.check_registers("after the dropped beats");

  bpd::Sampler sampler(b.rng.next());
  auto rows = bpd::measurements(kCheckType, sampler.sample(40, bpd::ErrorRates::uniform(0.003)));
  b.send(rows, 0, true, b.now() + 10, period_of(b, 60));
  b.drain(kDrainLimit, "the run");
  b.expect(static_cast<int>(b.taken.size()) == windows_of(39),
           std::to_string(b.taken.size()) + " records");
  b.check_registers("end");
}

// windows that start exactly 8 cycles after the end of the one before, ended by a decision and
// by the smallest budget

void test_end_to_start(Bench& b) {
  exact_timing(b);
  bpd::Sampler sampler(b.rng.next());

  // a final window of 4 rounds converges in iteration 0 while the ring is full, and the next
  // window waits behind it
  b.set_ctrl(0);
  uint64_t at = b.now() + 10;
  at = b.send(std::vector<Row>(4), 0, true, at, 1);
  auto rows = bpd::measurements(kCheckType, sampler.sample(48, bpd::ErrorRates::uniform(0.003)));
  b.send(rows, 0, true, at, 1);
  b.run(300);
  b.expect(b.model.ring_rounds(b.now()) == bpd::kRingRounds, "ring not full");
  b.set_ctrl(kCtrlEnable);
  b.drain(kDrainLimit, "the first part");
  b.expect(b.taken.size() == 4, std::to_string(b.taken.size()) + " records, expected 4");
  if (b.taken.size() >= 2) {
    const Taken& a = b.taken[0];
    const Taken& next = b.taken[1];
    b.expect(a.record.final_window && a.record.rounds == 4 && !a.record.failed &&
                 a.global_iteration == 0,
             "window of 4 rounds not converged in iteration 0");
    uint64_t end = a.valid_from - 2;
    b.note("A0 start " + std::to_string(a.start) + " end " + std::to_string(end) + ", B0 start " +
           std::to_string(next.start));
    b.expect(next.start == end + 8, "next window not started at e + 8");
  }

  // full windows under a budget of 16 cycles
  b.write_ok(kRegBudget, 16, "BUDGET");
  b.set_ctrl(0);
  auto more = bpd::measurements(kCheckType, sampler.sample(36, bpd::ErrorRates::uniform(0.003)));
  b.send(more, 0, true, b.now() + 10, 1);
  b.run(200);
  size_t from = b.taken.size();
  b.set_ctrl(kCtrlEnable);
  b.drain(kDrainLimit, "the budget part");
  b.expect(b.taken.size() == from + 2, "two budget records expected");
  if (b.taken.size() == from + 2) {
    const Taken& c0 = b.taken[from];
    const Taken& c1 = b.taken[from + 1];
    b.expect(c0.record.cause == kCauseBudget && c1.record.cause == kCauseBudget,
             "cause budget expected");
    b.expect(c0.start + 16 + 8 == c1.start, "second window not started at e + 8");
    b.note("C0 start " + std::to_string(c0.start) + " C1 start " + std::to_string(c1.start) +
           " latencies " + std::to_string(c0.cycle - c0.expected.beat_cycle) + " " +
           std::to_string(c1.cycle - c1.expected.beat_cycle));
  }
  b.write_ok(kRegBudget, 0x1900, "BUDGET");
  finish_case(b, "end");
}

Register registers("registers", test_registers);
Register counters("counters", test_counters);
Register single_errors("single_errors", test_single_errors);
Register final_lengths("final_lengths", test_final_lengths);
Register iterations("iterations", test_iterations);
Register random_stream("random", test_random);
Register queue_behind("queue_behind", test_queue_behind);
Register pass_period("pass_period", test_pass_period);
Register start_write("start_write", test_start_write);
Register enable("enable", test_enable);
Register budget("budget", test_budget);
Register sequence("sequence", test_sequence);
Register resync("resync", test_resync);
Register rewrite("rewrite", test_rewrite);
Register ring_full("ring_full", test_ring_full);
Register reset_mid_stream("reset_mid_stream", test_reset_mid_stream);
Register stream("stream", test_stream);
Register long_count("long_count", test_long_count);
Register end_to_start("end_to_start", test_end_to_start);

}  // namespace
}  // namespace bpd_top

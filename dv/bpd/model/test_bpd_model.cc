#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "../check/sar_bpd_graph.h"
#include "../sampler/sar_bpd_sampler.h"
#include "sar_bpd_model.h"

using namespace bpd;

namespace {

int passed = 0;
int failed = 0;

void expect(bool ok, const std::string& name, const std::string& detail = "") {
  if (ok) {
    ++passed;
    return;
  }
  ++failed;
  std::printf("FAIL %s%s%s\n", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
}

void expect_eq(int64_t seen, int64_t expected, const std::string& name) {
  expect(seen == expected, name,
         "seen " + std::to_string(seen) + ", expected " + std::to_string(expected));
}

constexpr uint32_t kRegCtrl = 0x004;
constexpr uint32_t kRegStatus = 0x008;
constexpr uint32_t kRegBudget = 0x00C;
constexpr uint32_t kRegPrior = 0x010;
constexpr uint32_t kRegIter = 0x01C;
constexpr uint32_t kRegCntWindows = 0x030;
constexpr uint32_t kRegCntConverged = 0x034;
constexpr uint32_t kRegCntFailed = 0x038;
constexpr uint32_t kRegCntBudget = 0x03C;
constexpr uint32_t kRegCntSeqErr = 0x040;
constexpr uint32_t kRegCntBeats = 0x044;
constexpr uint32_t kRegLatLast = 0x048;
constexpr uint32_t kRegLatMax = 0x04C;
constexpr uint32_t kRegIrqStatus = 0x050;
constexpr uint32_t kRegIrqEnable = 0x054;
constexpr uint32_t kRegHistIter = 0x080;
constexpr uint32_t kRegHistLat = 0x0C0;
constexpr uint32_t kRegObs = 0x100;

uint32_t read(const Model& m, uint64_t cycle, uint32_t addr) {
  bool error = false;
  return m.apb_read(cycle, addr, &error);
}

Beat beat_of(const Row& meas, uint32_t index, bool final_round) {
  return make_beat(meas, index, final_round);
}

// the three detectors of one data error, listed by hand
std::vector<Row> single_error(int rounds, int round, std::initializer_list<int> checks) {
  std::vector<Row> rows(rounds);
  for (int c : checks) rows[round][c] = true;
  return rows;
}

// transfers in cycle order: beats as soon as tready allows, records taken a fixed number of
// cycles after they become valid
struct Driver {
  explicit Driver(int check_type = kCheckX) : model(check_type) {}

  Model model;
  uint64_t now = 0;
  std::deque<Beat> beats;
  std::vector<uint64_t> beat_cycles;
  int take_delay = 0;
  bool taking = true;
  std::vector<Expected> records;
  std::vector<uint64_t> taken;

  void cycle() {
    if (!beats.empty() && model.tready(now)) {
      model.beat(now, beats.front());
      beats.pop_front();
      beat_cycles.push_back(now);
    }
    auto r = model.next_record();
    if (taking && r && now >= r->valid_cycle + uint64_t(take_delay)) {
      model.record_taken(now);
      records.push_back(*r);
      taken.push_back(now);
    }
    ++now;
  }

  void run_to(uint64_t cycle) {
    while (now < cycle) this->cycle();
  }

  void write(uint32_t addr, uint32_t data, uint32_t strobes = 0xF) {
    model.apb_write(now, addr, data, strobes);
    this->cycle();
  }

  // rows of a run of measurements, each a beat, the last with the final flag when final
  void queue_run(const std::vector<Row>& meas, bool final_run = true, uint32_t first = 0) {
    for (const Beat& b : run_beats(meas, first, final_run)) beats.push_back(b);
  }
};

std::vector<Row> quiet_rounds(int rounds) { return std::vector<Row>(rounds); }

// measurements of one data error of qubit in round, for rounds rounds of check_type
std::vector<Row> data_error_run(int check_type, int rounds, int qubit, int round) {
  History h;
  h.data.assign(rounds, Mask());
  h.meas.assign(rounds, Row());
  h.data[round][qubit] = true;
  return measurements(check_type, h);
}

// code

void test_code() {
  const int x_qubits[6] = {18, 1, 2, 75, 78, 84};
  const int z_qubits[6] = {3, 66, 60, 126, 77, 76};
  for (int e = 0; e < 6; ++e) {
    expect_eq(data_qubit(kCheckX, e, 0), x_qubits[e], "code, X check 0 edge " + std::to_string(e));
    expect_eq(data_qubit(kCheckZ, e, 0), z_qubits[e], "code, Z check 0 edge " + std::to_string(e));
  }
  expect_eq(data_qubit(kCheckX, 0, 6 * 11 + 5), 6 * 2 + 5, "code, X check (11, 5) edge 0 wraps");

  bool inverse = true;
  for (int type = 0; type < 2; ++type)
    for (int e = 0; e < 6; ++e)
      for (int c = 0; c < kPositions; ++c)
        inverse &= check_of_qubit(type, e, qubit_of_check(type, e, c)) == c;
  expect(inverse, "code, check_of_qubit inverts qubit_of_check");

  for (int type = 0; type < 2; ++type) {
    bpd_check::Gf2Matrix h = bpd_check::check_matrix(type);
    bool same = true, weight6 = true, three = true;
    for (int c = 0; c < kPositions; ++c) {
      Mask row;
      for (int e = 0; e < 6; ++e) row[data_qubit(type, e, c)] = true;
      weight6 &= row.count() == 6;
      for (int q = 0; q < kDataQubits; ++q) same &= h.get(c, q) == row[q];
    }
    for (int q = 0; q < kDataQubits; ++q) three &= h.col_weight(q) == 3;
    std::string name = type == kCheckX ? "X" : "Z";
    expect(same, "code, " + name + " edges match the polynomials");
    expect(weight6, "code, " + name + " checks have weight 6");
    expect(three, "code, " + name + ": every data qubit on 3 checks");
    expect_eq(bpd_check::rank(h), 66, "code, rank of H_" + name);
    expect_eq(int(bpd_check::logical_basis(type).size()), 12, "code, logical basis for " + name);
  }
  bpd_check::Gf2Matrix hx = bpd_check::check_matrix(kCheckX);
  bpd_check::Gf2Matrix hz = bpd_check::check_matrix(kCheckZ);
  expect((hx * hz.transpose()).is_zero(), "code, H_X H_Z^T = 0");
  expect_eq(kDataQubits - bpd_check::rank(hx) - bpd_check::rank(hz), 12, "code, k = 12");
}

// arithmetic

void test_arithmetic() {
  expect_eq(sat6(40), 31, "sat6 high");
  expect_eq(sat6(-40), -31, "sat6 low");
  expect_eq(sat6(-31), -31, "sat6 at the limit");
  expect_eq(sat10(600), 511, "sat10 high");
  expect_eq(sat10(-600), -511, "sat10 low");

  expect_eq(check_magnitude(6, 12), 9, "alpha 6, m 12: (72 + 4) >> 3");
  expect_eq(check_magnitude(6, 1), 1, "alpha 6, m 1 rounds up");
  expect_eq(check_magnitude(6, 3), 2, "alpha 6, m 3: 22 >> 3");
  expect_eq(check_magnitude(5, 3), 2, "alpha 5, m 3: 19 >> 3");
  expect_eq(check_magnitude(7, 4), 4, "alpha 7, m 4: 32 >> 3");
  expect_eq(check_magnitude(0, 31), 0, "alpha 0");
  expect_eq(check_magnitude(15, 31), 31, "alpha 15, m 31 limited to 31");

  expect_eq(effective_prior(12, 12, 7), 12, "memory, Q = P");
  expect_eq(effective_prior(12, -15, 0), 12, "memory, strength 0");
  expect_eq(effective_prior(12, 20, 5), 17, "memory, (40 + 4) >>> 3 = 5");
  expect_eq(effective_prior(12, 15, -2), 11, "memory, (-6 + 4) >>> 3 = -1");
  expect_eq(effective_prior(12, -15, 5), -5, "memory, (-135 + 4) >>> 3 = -17");
  expect_eq(effective_prior(0, 511, 15), 511, "memory, sat10 high");
  expect_eq(effective_prior(-32, -511, 15), -511, "memory, sat10 low");

  expect_eq(strength_index(0, 0, 0, 1), 11, "strength hash, leg 1 at the origin");
  expect_eq(strength_index(5, 1, 2, 3), 11, "strength hash, 25 + 3 + 14 + 33 = 75");
  expect_eq(strength_index(71, 2, 23, 7), 7, "strength hash, 355 + 6 + 161 + 77 = 599");

  Params p;
  int iteration = 0;
  expect_eq(leg_of(p, 15, &iteration), 0, "legs, iteration 15 in leg 0");
  expect_eq(iteration, 15, "legs, iteration 15 within leg 0");
  expect_eq(leg_of(p, 16, &iteration), 1, "legs, iteration 16 opens leg 1");
  expect_eq(iteration, 0, "legs, iteration 16 is 0 within leg 1");
  expect_eq(leg_of(p, 71, &iteration) * 100 + iteration, 707, "legs, iteration 71 is leg 7, 7");
}

// record layout

void test_record() {
  Record r;
  r.flips[0] = true;
  r.flips[143] = true;
  r.observables = 0x801;
  r.first = 0x12345678;
  r.rounds = 13;
  r.failed = true;
  r.final_window = true;
  r.last = true;
  r.cause = 2;
  r.leg = 9;
  r.iteration = 33;
  Words w = r.pack();
  expect_eq(w[0], 0x00000001, "record word 0");
  expect_eq(w[4], 0x88018000u, "record word 4: flip 143, observables 0 and 11, first [3:0]");
  expect_eq(w[5], 0xD1234567u, "record word 5: first [31:4], rounds [3:0]");
  // word 6: rounds[4] 0, failed 1, final 1, last 1, cause 2 at [5:4], leg 9 at [9:6], iter 33 at
  // [15:10]
  expect_eq(w[6], 0x0000866Eu, "record word 6");
  expect_eq(w[7], 0, "record word 7 reserved");
  Record back = Record::unpack(w);
  expect(back.flips == r.flips && back.observables == r.observables && back.first == r.first &&
             back.rounds == r.rounds && back.failed && back.final_window && back.last &&
             back.cause == 2 && back.leg == 9 && back.iteration == 33,
         "record unpack of pack");
}

// belief propagation by hand

void test_single_error_messages() {
  Params p;
  DecodeProbe probe;
  probe.iterations = 2;
  // E(75, 5) in a full window: right qubit R(0, 3) on X checks 0, 69 and 63
  std::vector<Row> rows = single_error(kWindowRounds, 5, {0, 69, 63});
  Decoded d = decode(kCheckX, rows, false, p, 71, &probe);
  const int rounds = kWindowRounds;
  int e75 = data_variable(75, 5);
  int e18 = data_variable(18, 5);
  int m0 = meas_variable(0, 5, rounds);
  int m0_before = meas_variable(0, 4, rounds);
  int far = data_variable(40, 0);
  int edge_meas = meas_variable(7, 23, rounds);

  expect(d.converged, "single error converges");
  expect_eq(d.global_iteration, 1, "single error, iteration 1");
  expect_eq(d.leg * 100 + d.iteration, 1, "single error, leg 0 iteration 1");
  expect_eq(probe.marginal[0][e75], 12, "iteration 0 marginal is the prior");
  expect_eq(probe.to_check[0][edge_slot(0, 5, 3)], 12, "iteration 0 message to check is sat6(12)");
  expect_eq(probe.to_var[0][edge_slot(0, 5, 3)], 0, "iteration 0 message to variable is 0");
  expect_eq(probe.to_var[1][edge_slot(0, 5, 3)], -9, "iteration 1, flagged D(0, 5) sends -9");
  expect_eq(probe.to_var[1][edge_slot(1, 5, 3)], 9, "iteration 1, quiet D(1, 5) sends +9");
  expect_eq(probe.prior[1][e75], 12, "iteration 1 effective prior with strength 0");
  expect_eq(probe.marginal[1][e75], -15, "E(75, 5) marginal 12 - 3 x 9");
  expect_eq(probe.to_check[1][edge_slot(69, 5, 4)], -6,
            "E(75, 5) sends -15 + 9 on edge 4 of D(69, 5)");
  expect_eq(probe.marginal[1][e18], 21, "E(18, 5) marginal 12 - 9 + 9 + 9");
  expect_eq(probe.to_check[1][edge_slot(0, 5, 0)], 30, "E(18, 5) sends 21 + 9 to D(0, 5)");
  expect_eq(probe.to_check[1][edge_slot(23, 5, 1)], 12, "E(18, 5) sends 21 - 9 to D(23, 5)");
  expect_eq(probe.marginal[1][m0], 12, "M(0, 5) marginal 12 - 9 + 9");
  expect_eq(probe.to_check[1][edge_slot(0, 5, 7)], 21, "M(0, 5) sends 12 + 9 to D(0, 5)");
  expect_eq(probe.marginal[1][m0_before], 12, "M(0, 4) marginal 12 + 9 - 9");
  expect_eq(probe.marginal[1][far], 39, "E(40, 0) marginal 12 + 27");
  expect_eq(probe.to_check[1][edge_slot(0, 0, 6)], 0, "no edge 6 in window round 0");
  expect_eq(probe.marginal[1][edge_meas], 21, "M(7, 23) on D(7, 23) alone: 12 + 9");
  expect_eq(probe.to_check[1][edge_slot(7, 23, 7)], 12, "M(7, 23) sends 21 - 9");
  int decided = 0;
  for (int t = 0; t < rounds; ++t) decided += int(d.data[t].count() + d.meas[t].count());
  expect(decided == 1 && d.data[5][75], "single error, only E(75, 5) decided");
}

void test_z_single_error() {
  // left qubit L(0, 3) lies on Z checks 0, 9 and 15
  Decoded d = decode(kCheckZ, single_error(kWindowRounds, 0, {0, 9, 15}), false, Params());
  expect(d.converged && d.global_iteration == 1 && d.data[0][3] && d.data[0].count() == 1,
         "Z type, E(3, 0) decided in iteration 1");
}

void test_two_errors_second_leg() {
  // E(75, 5) and E(18, 5) share D(0, 5), which stays quiet; T0 = 1 and T = 1 put iteration 2 in
  // leg 2, where E(75, 5) takes entry (15 + 3 + 35 + 22) mod 16 = 11 of the table, value 1
  Params p;
  p.t0 = 1;
  p.t = 1;
  p.legs = 4;
  DecodeProbe probe;
  probe.iterations = 3;
  decode(kCheckX, single_error(kWindowRounds, 5, {69, 63, 23, 22}), false, p, 3, &probe);
  if (probe.marginal.size() < 3) {
    expect(false, "two errors, three iterations run");
    return;
  }
  int e75 = data_variable(75, 5);
  expect_eq(probe.marginal[1][e75], 3, "two errors, E(75, 5) marginal 12 + 9 - 9 - 9");
  expect_eq(probe.prior[2][e75], 11, "two errors, leg 2 prior 12 + ((1 x -9 + 4) >>> 3)");

  bool formula = true;
  for (int t = 0; t < kWindowRounds; t += 7) {
    for (int q = 0; q < kDataQubits; q += 13) {
      int v = data_variable(q, t);
      int g = p.strength[strength_index(q % kPositions, q < kPositions ? 0 : 1, t, 2)];
      formula &= probe.prior[2][v] == effective_prior(12, probe.marginal[1][v], g);
    }
    for (int c = 0; c < kPositions; c += 11) {
      int v = meas_variable(c, t, kWindowRounds);
      int g = p.strength[strength_index(c, 2, t, 2)];
      formula &= probe.prior[2][v] == effective_prior(12, probe.marginal[1][v], g);
    }
  }
  expect(formula, "two errors, leg 2 priors follow the hash and the memory term");
}

void test_saturation() {
  Params p;
  p.prior_data = -32;
  DecodeProbe probe;
  probe.iterations = 1;
  decode(kCheckX, std::vector<Row>(kWindowRounds), false, p, 0, &probe);
  expect_eq(probe.to_check[0][edge_slot(0, 0, 0)], -31, "prior -32 sends sat6(-32) = -31");

  p.prior_data = 31;
  p.prior_meas = 31;
  probe.iterations = 2;
  std::vector<Row> rows(kWindowRounds);
  rows[3][5] = true;
  decode(kCheckX, rows, false, p, 1, &probe);
  int v = data_variable(100, 10);
  expect_eq(probe.marginal[1][v], 31 + 3 * 23,
            "prior 31: quiet checks send (6 x 31 + 4) >> 3 = 23");
  expect_eq(probe.to_check[1][edge_slot(check_of_qubit(kCheckX, 3, 100 - kPositions), 10, 3)], 31,
            "100 - 23 saturates to 31");
}

void test_empty_windows() {
  Decoded d = decode(kCheckX, std::vector<Row>(kWindowRounds), false, Params());
  expect(d.converged && d.global_iteration == 0, "empty window converges in iteration 0");
  Params p;
  p.prior_data = 0;
  p.prior_meas = 0;
  d = decode(kCheckZ, std::vector<Row>(7), true, p);
  expect(d.converged && d.global_iteration == 0, "empty final window with zero priors");
  p.prior_meas = -1;
  d = decode(kCheckX, std::vector<Row>(kWindowRounds), false, p);
  expect(!d.converged || d.global_iteration > 0, "negative measurement prior: no convergence in 0");
}

void test_legs_exhausted() {
  Params p;
  p.t0 = 1;
  p.t = 1;
  p.legs = 1;
  Decoded d = decode(kCheckX, single_error(kWindowRounds, 5, {0, 69, 63}), false, p);
  expect(!d.converged && d.last_iteration == 0 && d.global_iteration == 0,
         "one iteration only: single error fails");
}

// timing of one window

void test_final_window_timing() {
  Driver drv;
  drv.queue_run(quiet_rounds(24));
  drv.run_to(300);
  expect_eq(int(drv.records.size()), 1, "24 rounds, one record");
  if (drv.records.size() != 1) return;
  const Expected& x = drv.records[0];
  expect_eq(x.beat_cycle, 23, "24 rounds, completing beat in 23");
  expect_eq(x.start_cycle, 24, "24 rounds, start in a + 1");
  expect_eq(x.valid_cycle, 24 + 80 + 2, "24 rounds, valid at s + 3R + 8 + 2");
  expect(x.record.final_window && x.record.last && x.record.rounds == 24 && !x.record.failed &&
             x.record.first == 0 && x.record.iteration == 0,
         "24 rounds, record fields");
  expect_eq(read(drv.model, 106, kRegCntWindows), 0, "CNT_WINDOWS before x + 2");
  expect_eq(read(drv.model, 107, kRegCntWindows), 0, "CNT_WINDOWS in x + 1");
  expect_eq(read(drv.model, 108, kRegCntWindows), 1, "CNT_WINDOWS from x + 2");
  expect_eq(read(drv.model, 108, kRegLatLast), 106 - 23, "LAT_LAST is h - a");
  expect_eq(read(drv.model, 108, kRegHistIter + 4), 1, "HIST_ITER bin 1 for iteration 0");
  expect_eq(read(drv.model, 108, kRegHistLat + 4 * 15), 1, "HIST_LAT bin 15 for latency 83");
  expect_eq(read(drv.model, 24, kRegCntBeats), 23, "CNT_BEATS in 24 counts beats up to 22");
  expect_eq(read(drv.model, 25, kRegCntBeats), 24, "CNT_BEATS in 25 counts all 24");
}

void test_single_error_timing() {
  Driver drv;
  drv.queue_run(data_error_run(kCheckX, 24, 75, 5));
  drv.run_to(400);
  if (drv.records.size() != 1) {
    expect(false, "single error run, one record");
    return;
  }
  const Expected& x = drv.records[0];
  expect_eq(x.valid_cycle, 24 + 72 + 80 + 2, "single error, valid at s + P + 3R + 10");
  expect(x.record.flips.count() == 1 && x.record.flips[75], "single error, flip mask");
  expect_eq(x.record.iteration, 1, "single error, iteration 1 in the record");
  expect_eq(read(drv.model, x.valid_cycle + 2, kRegHistIter + 8), 1, "HIST_ITER bin 2 for n = 1");

  auto events = bpd_check::window_events(kCheckX, x.data_decisions, x.meas_decisions, true);
  expect(events == x.detectors, "single error, the graph of the code gives back the detectors");
}

void test_final_lengths() {
  struct Length {
    int f;
    int window;
    int rounds;
  };
  const Length lengths[] = {{0, 0, 1},   {5, 0, 6},   {11, 0, 12}, {12, 0, 13}, {23, 0, 24},
                            {24, 1, 13}, {30, 1, 19}, {35, 1, 24}, {36, 2, 13}, {47, 2, 24}};
  for (const Length& l : lengths) {
    Driver drv;
    drv.queue_run(quiet_rounds(l.f + 1));
    drv.run_to(2000);
    std::string name = "final flag on round " + std::to_string(l.f);
    expect_eq(int(drv.records.size()), l.window + 1, name + ", records");
    if (int(drv.records.size()) != l.window + 1) continue;
    const Expected& x = drv.records.back();
    expect(x.record.final_window && x.record.last && x.record.rounds == l.rounds &&
               x.record.first == uint32_t(12 * l.window) && x.window_rounds == l.rounds,
           name + ", final window of " + std::to_string(l.rounds) + " rounds");
    expect_eq(x.end_cycle - x.start_cycle, 3 * l.rounds + 8, name + ", decision at s + 3R + 8");
    for (size_t k = 0; k + 1 < drv.records.size(); ++k)
      expect(!drv.records[k].record.final_window && drv.records[k].record.rounds == 12,
             name + ", window " + std::to_string(k) + " commits 12");
  }

  // one round with an error of R(0, 3): pass period 18, decision of iteration 1 at s + 18 + 11
  Driver drv;
  drv.queue_run(data_error_run(kCheckX, 1, 75, 0));
  drv.run_to(200);
  expect(drv.records.size() == 1 && drv.records[0].record.flips[75] &&
             drv.records[0].end_cycle == drv.records[0].start_cycle + 29 &&
             drv.records[0].record.rounds == 1,
         "one-round run with an error decodes in iteration 1 at s + 29");
}

void test_ring_and_start_rules() {
  // 36 rounds fill the ring; the first window frees its 12 rounds at e + 2
  Driver drv;
  drv.queue_run(quiet_rounds(36));
  drv.run_to(36);
  expect(drv.model.tready(35), "ring, tready with 35 rounds held");
  expect(!drv.model.tready(36), "ring, tready low with 36 rounds held");
  expect_eq(drv.model.ring_rounds(36), 36, "ring, 36 rounds held");
  expect_eq(drv.model.queued(36), 1, "ring, window 1 queued behind window 0");
  drv.run_to(400);
  if (drv.records.size() != 2) {
    expect(false, "ring, two records");
    return;
  }
  expect_eq(drv.records[0].start_cycle, 24, "window 0 starts in 24");
  expect_eq(drv.records[0].end_cycle, 104, "window 0 ends in 104");
  expect(!drv.records[0].record.final_window && drv.records[0].record.rounds == 12,
         "window 0 commits 12 rounds");
  expect_eq(drv.records[1].start_cycle, 112, "window 1 starts in e' + 8");
  expect_eq(drv.records[1].record.first, 12, "window 1 starts at round 12");

  Driver late;
  late.take_delay = 30;
  late.queue_run(quiet_rounds(36));
  late.run_to(500);
  if (late.records.size() == 2)
    expect_eq(late.records[1].start_cycle, late.taken[0] + 1, "record taken late: start in h' + 1");
  else
    expect(false, "late taking, two records");

  // frees at e + 2 = 106
  Model m(kCheckX);
  for (int r = 0; r < 36; ++r) m.beat(uint64_t(r), beat_of(Row(), uint32_t(r), r == 35));
  expect(!m.tready(105), "ring, still full in e + 1");
  m.record_taken(106);
  expect(m.tready(106), "ring, 12 rounds freed in e + 2");
}

void test_queue_full() {
  Driver drv;
  drv.write(kRegCtrl, 0);
  for (int n = 0; n < 4; ++n) drv.beats.push_back(beat_of(Row(), 0, true));
  drv.run_to(8);
  expect_eq(drv.beat_cycles.size(), 4, "queue, four one-round runs taken");
  expect(drv.model.tready(4), "queue, tready with 3 queued");
  expect(!drv.model.tready(5), "queue, tready low with 4 queued");
  expect_eq(drv.model.queued(5), 4, "queue holds 4");
  expect(!drv.model.next_record(), "queue, no record while ENABLE is clear");
  drv.run_to(10);
  drv.write(kRegCtrl, 1);  // written in 10, seen from 11
  auto r = drv.model.next_record();
  expect(r && r->start_cycle == 11, "queue, start in the cycle after ENABLE is written");
  expect(!drv.model.tready(11), "queue, still full in s");
  expect(drv.model.tready(12), "queue, a slot in s + 1");
  expect_eq(drv.model.queued(12), 3, "queue holds 3 in s + 1");
}

void test_carry() {
  // M(10, 11): the measurement of check 10 in round 11 is wrong
  History h;
  h.data.assign(36, Mask());
  h.meas.assign(36, Row());
  h.meas[11][10] = true;
  Driver drv;
  drv.queue_run(measurements(kCheckX, h));
  drv.run_to(600);
  if (drv.records.size() != 2) {
    expect(false, "carry, two records");
    return;
  }
  const Expected& w0 = drv.records[0];
  const Expected& w1 = drv.records[1];
  expect(w0.record.flips.none() && w0.record.iteration == 1 && w0.meas_decisions[11][10],
         "carry, window 0 decides M(10, 11) in iteration 1");
  expect(w1.carry_in.count() == 1 && w1.carry_in[10], "carry, window 1 takes M(10, 11)");
  expect(w1.detectors[0].none() && w1.record.iteration == 0 && !w1.record.failed,
         "carry, cancels D(10, 0) of window 1, which converges in iteration 0");

  // a failed window hands on no carry
  Driver fail;
  fail.write(kRegBudget, 16);
  fail.queue_run(measurements(kCheckX, h));
  fail.run_to(600);
  if (fail.records.size() == 2) {
    expect(fail.records[0].record.failed && fail.records[0].record.cause == 2,
           "carry, window 0 fails on a budget of 16");
    expect(fail.records[1].carry_in.none() && fail.records[1].detectors[0][10],
           "carry, none after a failed window");
  } else {
    expect(false, "carry with failure, two records");
  }
}

// budget against the decision in the same cycle, and the legs

Expected one_window(uint32_t budget, uint32_t iter) {
  Driver drv;
  drv.write(kRegBudget, budget);
  if (iter) drv.write(kRegIter, iter);
  drv.queue_run(data_error_run(kCheckX, 24, 75, 5));
  drv.run_to(600);
  return drv.records.empty() ? Expected() : drv.records[0];
}

void test_budget_and_legs() {
  Expected x = one_window(152, 0);
  expect(!x.record.failed && x.end_cycle == x.start_cycle + 152,
         "budget 152: the decision of iteration 1 in s + BUDGET is taken");
  x = one_window(151, 0);
  expect(x.record.failed && x.record.cause == 2 && x.end_cycle == x.start_cycle + 151 &&
             x.record.flips.none() && x.record.iteration == 0 && x.record.leg == 0 &&
             x.record.rounds == 24 && x.record.last && x.global_iteration == -1,
         "budget 151: failed with cause budget in s + 151");
  x = one_window(80, 0x00010101);
  expect(x.record.failed && x.record.cause == 1 && x.end_cycle == x.start_cycle + 80,
         "one iteration, budget 80: legs in the budget cycle");
  x = one_window(79, 0x00010101);
  expect(x.record.failed && x.record.cause == 2 && x.end_cycle == x.start_cycle + 79,
         "one iteration, budget 79: budget");
  x = one_window(16, 0);
  expect(x.record.failed && x.record.cause == 2 && x.valid_cycle == x.start_cycle + 18,
         "budget 16, no decision: valid in s + 18");
}

void test_leg_reporting() {
  Sampler sampler(11);
  Params p;
  p.t0 = 2;
  p.t = 3;
  bool seen = false, consistent = true;
  for (int trial = 0; trial < 400 && !seen; ++trial) {
    History h = sampler.sample(kWindowRounds, ErrorRates::uniform(0.02));
    std::vector<Row> rows = bpd_check::detection_events(measurements(kCheckX, h));
    Decoded d = decode(kCheckX, rows, true, p);
    if (!d.converged || d.leg == 0) continue;
    seen = true;
    consistent = d.global_iteration == p.t0 + (d.leg - 1) * p.t + d.iteration && d.iteration < p.t;
  }
  expect(seen && consistent, "a window converging in leg 1 or later reports leg and iteration");
}

// shadow registers at the start

void test_shadow_at_start() {
  // the window starts in a + 1 for the beat of round 23 in cycle 23
  for (int when = 22; when <= 24; ++when) {
    Driver drv;
    drv.queue_run(data_error_run(kCheckX, 24, 75, 5));
    drv.run_to(uint64_t(when));
    drv.write(kRegObs + 8, 1u << (75 - 64));  // mask 0, word 2, bit 75
    drv.run_to(400);
    if (drv.records.size() != 1) {
      expect(false, "shadow, one record");
      continue;
    }
    bool taken = drv.records[0].record.observables & 1;
    expect(taken == (when < 24),
           "shadow, mask written in " + std::to_string(when) + " for a start in 24");
    uint32_t status = read(drv.model, 399, kRegStatus);
    expect(((status >> 4) & 1) == (when >= 24 ? 1u : 0u),
           "shadow, PENDING after a write in " + std::to_string(when));
  }
}

// sequence errors, closing records and resync

void test_sequence_error() {
  Driver drv;
  drv.queue_run(quiet_rounds(30), false);
  drv.beats.push_back(beat_of(Row(), 40, false));
  drv.run_to(200);
  expect_eq(read(drv.model, 32, kRegCntSeqErr), 1, "sequence, counted in a + 2");
  expect_eq(read(drv.model, 31, kRegCntSeqErr), 0, "sequence, not yet in a + 1");
  expect_eq(read(drv.model, 32, kRegIrqStatus), 8, "sequence, IRQ_STATUS.SEQ");
  if (drv.records.size() != 2) {
    expect(false, "sequence, window 0 and a closing record");
    return;
  }
  const Expected& c = drv.records[1];
  expect(c.closing && c.record.failed && c.record.cause == 3 && c.record.last &&
             !c.record.final_window && c.record.first == 12 && c.record.rounds == 18 &&
             c.record.flips.none() && c.record.observables == 0,
         "sequence, closing record of rounds 12 to 29");
  expect_eq(c.start_cycle, 112, "sequence, closing record starts in e' + 8");
  expect_eq(c.valid_cycle, 114, "sequence, closing record valid in s + 2");
  expect_eq(read(drv.model, 200, kRegCntWindows), 1,
            "sequence, closing record not a window record");
  expect_eq(read(drv.model, 200, kRegCntFailed), 0, "sequence, closing record not counted failed");
  expect_eq(drv.model.ring_rounds(116), 0, "sequence, closing record frees its 18 rounds");
  expect_eq(read(drv.model, 200, kRegStatus) & 3, 1, "sequence, resync after the breaking beat");

  // resync: dropped beats, the final flag ends it, then a sequence error between runs
  drv.beats.push_back(beat_of(Row(), 41, false));
  drv.beats.push_back(beat_of(Row(), 42, true));
  drv.run_to(210);
  expect_eq(read(drv.model, 210, kRegStatus) & 3, 0,
            "resync ends after the beat with the final flag");
  expect_eq(read(drv.model, 210, kRegCntSeqErr), 1, "resync beats are not sequence errors");
  drv.beats.push_back(beat_of(Row(), 7, true));
  drv.beats.push_back(beat_of(Row(), 8, true));
  drv.run_to(220);
  expect_eq(read(drv.model, 220, kRegCntSeqErr), 2, "between runs, index 7 is a sequence error");
  expect_eq(read(drv.model, 220, kRegStatus) & 3, 0, "the next final flag ends that resync");
  drv.beats.push_back(beat_of(Row(), 0, true));
  drv.run_to(400);
  expect(drv.records.size() == 3 && drv.records[2].record.rounds == 1 &&
             drv.records[2].record.final_window,
         "a one-round run after resync");
  expect_eq(read(drv.model, 400, kRegCntBeats), 36, "every beat counted");
  expect(drv.model.fault().empty(), "sequence, no fault: " + drv.model.fault());
}

void test_break_by_new_run() {
  Driver drv;
  drv.queue_run(quiet_rounds(7), false);
  drv.queue_run(quiet_rounds(24));
  drv.run_to(300);
  if (drv.records.size() != 2) {
    expect(false, "index 0 breaks a run: closing record and the new run's window");
    return;
  }
  const Expected& c = drv.records[0];
  expect(c.closing && c.record.first == 0 && c.record.rounds == 7 && c.start_cycle == 8 &&
             c.valid_cycle == 10,
         "index 0 breaks a run, closing record of rounds 0 to 6");
  expect_eq(drv.records[1].start_cycle, 31, "the new run's window starts in a + 1");
  expect_eq(drv.records[1].run, c.run + 1, "the new run is the next run");
  expect_eq(read(drv.model, 300, kRegCntSeqErr), 1, "index 0 in an open run is a sequence error");

  // breaking beat with the final flag: the resync goes on
  Driver again;
  again.queue_run(quiet_rounds(3), false);
  again.beats.push_back(beat_of(Row(), 9, true));
  again.beats.push_back(beat_of(Row(), 10, false));
  again.run_to(100);
  expect_eq(read(again.model, 100, kRegStatus) & 3, 1,
            "final flag of the breaking beat keeps resync");
}

void test_resync_after_reset() {
  Driver drv;
  drv.beats.push_back(beat_of(Row(), 3, false));
  drv.beats.push_back(beat_of(Row(), 4, true));
  drv.beats.push_back(beat_of(Row(), 0, true));
  drv.run_to(100);
  expect(drv.records.size() == 1 && drv.records[0].record.rounds == 1, "reset resync, then a run");
  expect_eq(read(drv.model, 100, kRegCntSeqErr), 0, "reset resync counts no sequence error");

  Driver other;
  other.beats.push_back(beat_of(Row(), 5, true));
  other.beats.push_back(beat_of(Row(), 0, true));
  other.run_to(100);
  expect_eq(int(other.records.size()), 1, "the first beat after reset is dropped, not a run");
}

// registers

void test_registers() {
  Model m(kCheckX);
  const std::pair<uint32_t, uint32_t> resets[] = {
      {0x000, 0x53425044}, {0x004, 0x1},        {0x008, 0x1},        {0x00C, 0x1900},
      {0x010, 0x0C0C},     {0x014, 0x6},        {0x018, 0x0},        {0x01C, 0x00080810},
      {0x020, 0x00031E05}, {0x024, 0x01021F04}, {0x028, 0x01041E05}, {0x02C, 0x00021F03}};
  for (const auto& r : resets)
    expect_eq(read(m, 1, r.first), r.second, "reset value at " + std::to_string(r.first));

  bool error = false;
  expect_eq(m.apb_read(1, 0x058, &error), 0, "unmapped read gives zero");
  expect(error, "unmapped read gives pslverr");
  m.apb_read(1, 0x114, &error);
  expect(error, "word 5 of a mask is unmapped");
  m.apb_read(1, 0x270, &error);
  expect(!error, "word 4 of mask 11 is mapped");
  expect_eq(read(m, 1, 0x003), 0x53425044, "paddr[1:0] ignored");
  expect(m.apb_write_error(0x000) && m.apb_write_error(0x008) && m.apb_write_error(0x030) &&
             m.apb_write_error(0x080) && m.apb_write_error(0x300) && !m.apb_write_error(0x050),
         "writes to read-only and unmapped offsets give pslverr");

  m.apb_write(2, kRegBudget, 5, 0xF);
  expect_eq(read(m, 3, kRegBudget), 16, "BUDGET minimum 16");
  m.apb_write(4, kRegBudget, 0x1234, 0x4);
  expect_eq(read(m, 5, kRegBudget), 16, "BUDGET write without its bytes changes nothing");
  m.apb_write(6, kRegBudget, 0x0000AB00, 0x2);
  expect_eq(read(m, 7, kRegBudget), 0xAB10, "BUDGET byte 1 alone");
  m.apb_write(8, kRegIter, 0, 0xF);
  expect_eq(read(m, 9, kRegIter), 0x00010101, "ITER minimums");
  m.apb_write(10, kRegIter, 0xFFFFFFFF, 0x4);
  expect_eq(read(m, 11, kRegIter), 0x000F0101, "ITER byte 2 sets LEGS only");
  m.apb_write(12, kRegPrior, 0xFFFFFFFF, 0xF);
  expect_eq(read(m, 13, kRegPrior), 0x3F3F, "PRIOR fields");
  expect(m.shadow().prior_data == -1 && m.shadow().prior_meas == -1, "PRIOR fields signed");
  m.apb_write(14, 0x020, 0xFFFFFFFF, 0xF);
  expect_eq(read(m, 15, 0x020), 0x1F1F1F1F, "strength table fields");
  m.apb_write(16, kRegObs + 0x20 * 11 + 16, 0xFFFFFFFF, 0xF);
  expect_eq(read(m, 17, kRegObs + 0x20 * 11 + 16), 0xFFFF, "mask word 4 holds 16 bits");
  expect(m.shadow().obs_mask[11].count() == 16 && m.shadow().obs_mask[11][143],
         "mask 11 bits 128 to 143");
  m.apb_write(18, kRegCtrl, 0xFFFFFFFF, 0xF);
  expect_eq(read(m, 19, kRegCtrl), 0xFF01, "CTRL reads CLEAR as zero");
  expect_eq(read(m, 30, kRegStatus) & 0x10, 0x10, "STATUS.PENDING after parameter writes");
}

void test_counters_and_clear() {
  Model m(kCheckX);
  for (int r = 0; r < 3; ++r) m.beat(uint64_t(r), beat_of(Row(), uint32_t(r), false));
  expect_eq(read(m, 1, kRegCntBeats), 0, "counter, event of 0 not seen in 1");
  expect_eq(read(m, 2, kRegCntBeats), 1, "counter, event of 0 seen in 2");
  expect_eq(read(m, 3, kRegCntBeats), 2, "counter, events of 0 and 1 seen in 3");
  m.apb_write(3, kRegCtrl, 0x3, 0x1);
  expect_eq(read(m, 4, kRegCntBeats), 0, "CLEAR in 3 loses the update at the end of 3");
  m.beat(3, beat_of(Row(), 3, false));
  expect_eq(read(m, 5, kRegCntBeats), 1, "an event in the CLEAR cycle survives");
  expect_eq(read(m, 5, kRegStatus) & 0x3F03, 0x0402, "STATUS RUN with 4 rounds held");
  expect_eq(m.status_exact_mask(2) & 3, 0,
            "STATUS RUN not vouched for two cycles after the run opens");
  expect_eq(m.status_exact_mask(7) & 0x73F1F, 0x73F1F, "STATUS bits vouched for once settled");
}

void test_irq() {
  Driver drv;
  drv.write(kRegIrqEnable, 0x1);
  drv.queue_run(quiet_rounds(1));
  drv.run_to(100);
  if (drv.taken.size() != 1) {
    expect(false, "irq, one record");
    return;
  }
  uint64_t h = drv.taken[0];
  expect(!drv.model.irq(h + 1), "irq low in h + 1");
  expect(drv.model.irq(h + 2), "irq high in h + 2");
  expect_eq(read(drv.model, h + 2, kRegIrqStatus), 1, "IRQ_STATUS.RECORD");
  drv.model.apb_write(100, kRegIrqStatus, 0xF, 0x1);
  expect(!drv.model.irq(101), "irq low after W1C");

  // a set at the end of the W1C cycle wins
  Driver both;
  both.queue_run(quiet_rounds(1));
  while (both.taken.empty() && both.now < 100) both.cycle();
  both.model.apb_write(both.now, kRegIrqStatus, 0x1, 0x1);
  expect_eq(read(both.model, both.now + 1, kRegIrqStatus), 1,
            "IRQ_STATUS set and cleared in one cycle stays set");
}

void test_histogram_shift() {
  Driver drv;
  drv.write(kRegCtrl, 0x1 | 4u << 8 | 1u << 12);
  drv.queue_run(data_error_run(kCheckX, 24, 75, 5));
  drv.run_to(400);
  if (drv.records.size() != 1) {
    expect(false, "histograms, one record");
    return;
  }
  uint32_t latency = uint32_t(drv.taken[0] - drv.records[0].beat_cycle);
  expect_eq(read(drv.model, 400, kRegHistIter + 4), 1, "HIST_ITER bin (1 + 1) >> 1");
  expect_eq(read(drv.model, 400, kRegHistLat + 4 * std::min(15u, latency >> 4)), 1,
            "HIST_LAT bin latency >> 4");
  expect_eq(read(drv.model, 400, kRegLatMax), latency, "LAT_MAX");
  expect_eq(read(drv.model, 400, kRegCntConverged), 1, "CNT_CONVERGED");
  expect_eq(read(drv.model, 400, kRegCntBudget), 0, "CNT_BUDGET");
}

void test_faults_and_reset() {
  Model m(kCheckX);
  m.record_taken(5);
  expect(!m.fault().empty(), "a record taken with none due is a fault");

  Driver drv;
  drv.write(kRegBudget, 100);
  drv.queue_run(quiet_rounds(30), false);
  drv.run_to(60);
  drv.model.reset();
  expect_eq(read(drv.model, 61, kRegBudget), 0x1900, "reset restores BUDGET");
  expect_eq(read(drv.model, 61, kRegStatus), 1, "reset leaves ingest resyncing");
  expect(drv.model.tready(61) && !drv.model.next_record() && drv.model.backlog() == 0,
         "reset empties the ring, the queue and the record");
}

// a random stream through the model, every converged window checked by the graph of the code

void test_random_stream() {
  Sampler sampler(5);
  for (int type = 0; type < 2; ++type) {
    Driver drv(type);
    History h = sampler.sample(12 * 20 + 7, ErrorRates::uniform(0.004));
    drv.queue_run(measurements(type, h));
    drv.run_to(40000);
    bool consistent = true, ordered = true;
    Mask correction;
    for (size_t k = 0; k < drv.records.size(); ++k) {
      const Expected& x = drv.records[k];
      ordered &= x.record.first == uint32_t(12 * k);
      if (x.record.failed) continue;
      consistent &= bpd_check::window_events(type, x.data_decisions, x.meas_decisions,
                                             x.record.final_window) == x.detectors;
      correction ^= x.record.flips;
    }
    std::string name = type == kCheckX ? "X" : "Z";
    expect_eq(int(drv.records.size()), 20, "random " + name + ", 20 windows");
    expect(ordered, "random " + name + ", records in window order");
    expect(consistent, "random " + name + ", decisions reproduce the detectors");
    bool all_converged = true;
    for (const Expected& x : drv.records) all_converged &= !x.record.failed;
    if (all_converged) {
      expect(bpd_check::syndrome(type, correction ^ h.total()).none(),
             "random " + name + ", the residual has no syndrome");
    }
    expect(drv.model.fault().empty(), "random " + name + ", no fault");
  }
}

}  // namespace

int main() {
  test_code();
  test_arithmetic();
  test_record();
  test_single_error_messages();
  test_z_single_error();
  test_two_errors_second_leg();
  test_saturation();
  test_empty_windows();
  test_legs_exhausted();
  test_final_window_timing();
  test_single_error_timing();
  test_final_lengths();
  test_ring_and_start_rules();
  test_queue_full();
  test_carry();
  test_budget_and_legs();
  test_leg_reporting();
  test_shadow_at_start();
  test_sequence_error();
  test_break_by_new_run();
  test_resync_after_reset();
  test_registers();
  test_counters_and_clear();
  test_irq();
  test_histogram_shift();
  test_faults_and_reset();
  test_random_stream();
  std::printf("bpd model self-test: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <set>

#include "bench.h"

namespace top {
namespace {

using sar::Beat;
using sar::Checks;

constexpr int kSpaceEdges = 169;
constexpr int kTimeBase = 169;
constexpr int kDiagBase = 253;

// an error on edge k of round r of a run toggles the events of the edge's endpoints
void flip_edge(std::vector<Checks>& events, int round, int k) {
  sar::Edge edge;
  int span = round + 1 < static_cast<int>(events.size()) ? 2 : 1;
  if (!sar::edge_of(k, span, false, &edge)) {
    throw Failure("stimulus: edge " + std::to_string(k) + " of round " + std::to_string(round) +
                  " does not exist");
  }
  events[round].flip(edge.a);
  if (edge.b != sar::kBoundary) events[round + edge.b / sar::kChecks].flip(edge.b % sar::kChecks);
}

int qubit(int r, int c) { return 13 * r + c; }

std::vector<Checks> noise(Bench& b, int rounds, double p) {
  sar::Sampler sampler(b.rng.next(), sar::uniform_rates(p));
  return sampler.run(rounds, true).events;
}

std::vector<Beat> beats(const std::vector<Checks>& events, bool final_flag = true,
                        uint32_t first = 0) {
  return sar::beats_from_events(events, final_flag, first);
}

Beat stray_beat(uint32_t index, bool final_flag = false) {
  Beat beat;
  beat.index = index;
  beat.final_flag = final_flag;
  return beat;
}

void all_events(std::vector<Checks>& events, int from, int to) {
  for (int r = from; r <= to; ++r) events[r].set();
}

int rounds_for(int windows) { return 13 * windows + 13; }

void wait_taken(Bench& b, uint64_t count, uint64_t limit = 2000000) {
  b.run_until([&] { return b.source.sent >= count; }, limit, "beat " + std::to_string(count));
}

// directed cases

void test_tie_boundary(Bench& b) {
  b.traffic_from_params();
  const uint32_t tables[] = {0x88888888, 0x33333333, 0x88844488, 0x11111111};
  for (uint32_t table : tables) {
    b.write(kRegWeights, table);
    int rounds = 52;
    std::vector<Checks> events(rounds);
    for (int slot = 0; slot < 12; ++slot) {
      int round = 1 + 4 * slot;
      int row = 2 * static_cast<int>(b.rng.below(6));
      switch (slot % 4) {
        case 0:  // defects on checks (row, 0) and (row + 2, 0), tie against column 0
          flip_edge(events, round, qubit(row, 0));
          flip_edge(events, round, qubit(row + 1, 0));
          break;
        case 1:  // the same against column 12
          flip_edge(events, round, qubit(row, 12));
          flip_edge(events, round, qubit(row + 1, 12));
          break;
        case 2:  // measurement error on a check with a column-0 boundary edge
          flip_edge(events, round, kTimeBase + 6 * row);
          break;
        default:  // diagonal of a check with no hook partner
          flip_edge(events, round, kDiagBase + 6 * row);
          break;
      }
    }
    b.source.push(beats(events));
    b.drain();
  }
  b.write(kRegWeights, kWeightsReset);
}

void test_commit_straddle(Bench& b) {
  b.traffic_from_params();
  int windows = static_cast<int>(b.test.integer("windows", 8));
  int rounds = rounds_for(windows);
  std::vector<Checks> events(rounds);
  for (int n = 0; n < windows; ++n) {
    int line = 13 * n + 12;
    int check = static_cast<int>(b.rng.below(sar::kChecks));
    flip_edge(events, line, kTimeBase + check);
    flip_edge(events, line, kDiagBase + static_cast<int>(b.rng.below(sar::kChecks)));
    int r = 1 + static_cast<int>(b.rng.below(11));
    int c = 1 + static_cast<int>(b.rng.below(11));
    flip_edge(events, line - 1, qubit(r, c));
    flip_edge(events, line, kTimeBase + check);
    flip_edge(events, line + 1, qubit(r, c + 1));
    flip_edge(events, line + 1, kTimeBase + static_cast<int>(b.rng.below(sar::kChecks)));
    flip_edge(events, line + 2, kDiagBase + static_cast<int>(b.rng.below(sar::kChecks)));
  }
  b.source.push(beats(events));
  b.drain();
}

void test_empty_window(Bench& b) {
  b.traffic_from_params();
  b.source.push(beats(std::vector<Checks>(rounds_for(4))));
  b.source.push(beats(std::vector<Checks>(1)));
  b.source.push(beats(std::vector<Checks>(26)));
  b.source.push(beats(std::vector<Checks>(27)));
  b.drain();
}

void test_edge_store_overflow(Bench& b) {
  b.traffic_from_params();
  std::vector<Checks> chosen;
  for (double density = 0.04; density < 0.24 && chosen.empty(); density += 0.02) {
    for (int attempt = 0; attempt < 4 && chosen.empty(); ++attempt) {
      std::vector<int> vertices;
      for (int v = 0; v < sar::kVertices; ++v) {
        if (b.rng.chance(density)) vertices.push_back(v);
      }
      if (vertices.size() > sar::kDefectDepth) continue;
      sar::WindowIn in;
      in.events = sar::events_from_defects(26, vertices);
      in.final_window = true;
      in.weights = unpack_weights(kWeightsReset);
      sar::WindowOut out = sar::decode_window(in);
      if (out.store_overflow && !out.defect_overflow) chosen = in.events;
    }
  }
  if (chosen.empty()) {
    throw Failure("stimulus: no defect pattern under 512 defects overflows the edge store");
  }

  // the dense window as a final window, then inside a long run, then normal windows
  b.source.push(beats(chosen));
  std::vector<Checks> run = noise(b, rounds_for(5), 0.001);
  for (int t = 0; t < 26; ++t) run[26 + t] ^= chosen[t];
  b.source.push(beats(run));
  b.source.push(beats(noise(b, rounds_for(3), 0.003)));
  b.drain();
}

// windows of more than 512 defects must fail, through whichever store fills first
void report_store_failures(Bench& b, uint64_t least) {
  uint64_t defect = b.board.causes[sar::kDefect];
  uint64_t edge = b.board.causes[sar::kEdge];
  uint64_t budget = b.board.causes[sar::kBudget];
  std::printf("note: failures by defect store %llu, edge store %llu, budget %llu\n",
              static_cast<unsigned long long>(defect), static_cast<unsigned long long>(edge),
              static_cast<unsigned long long>(budget));
  if (defect + edge + budget < least) {
    b.fail("expected at least " + std::to_string(least) + " store or budget failures");
  }
}

void test_defect_store_overflow(Bench& b) {
  b.traffic_from_params();
  // 336 defects in each of half-windows 2 and 3, so only window 2 holds more than 512
  std::vector<Checks> events = noise(b, rounds_for(7), 0.001);
  all_events(events, 27, 30);
  all_events(events, 40, 43);
  b.source.push(beats(events));

  // exactly 512 and 513 defects in one final window
  for (int extra : {8, 9}) {
    std::vector<Checks> window(26);
    all_events(window, 2, 7);
    for (int c = 0; c < extra; ++c) window[10].set(c * 9);
    b.source.push(beats(window));
  }
  b.source.push(beats(noise(b, rounds_for(3), 0.003)));
  b.drain();
  report_store_failures(b, 4);
}

// one cluster of more than 546 vertices, grown through cheap spacelike and diagonal edges
void test_peel_stack_overflow(Bench& b) {
  b.traffic_from_params();
  const uint32_t table = static_cast<uint32_t>(b.test.integer("weights_table", 0xFF1FF111));
  std::vector<std::vector<Checks>> chosen;
  for (int attempt = 0; attempt < 400 && chosen.size() < 3; ++attempt) {
    std::vector<int> vertices;
    for (int i = 0; i <= attempt % 3; ++i) vertices.push_back(b.rng.below(sar::kVertices));
    sar::WindowIn in;
    in.events = sar::events_from_defects(26, vertices);
    in.final_window = true;
    in.weights = unpack_weights(table);
    sar::WindowOut out = sar::decode_window(in);
    if (out.peel_overflow && !out.store_overflow && !out.defect_overflow) {
      chosen.push_back(in.events);
    }
  }
  if (chosen.empty()) throw Failure("stimulus: no pattern overflows a peel stack alone");

  b.write(kRegBudget, 0xFFFF);
  b.write(kRegWeights, table);
  for (const auto& events : chosen) b.source.push(beats(events));
  b.drain();
  uint64_t peel = b.board.causes[sar::kPeel];
  uint64_t edge = b.board.causes[sar::kEdge];
  uint64_t budget = b.board.causes[sar::kBudget];
  std::printf("note: %zu windows, failures by peel stack %llu, edge store %llu, budget %llu\n",
              chosen.size(), static_cast<unsigned long long>(peel),
              static_cast<unsigned long long>(edge), static_cast<unsigned long long>(budget));
  if (peel + edge + budget < chosen.size()) {
    b.fail("a window with an oversized cluster did not fail");
  }
  if (peel == 0) b.fail("no window failed by its peel stack");

  b.write(kRegWeights, kWeightsReset);
  b.write(kRegBudget, kBudgetReset);
  b.source.push(beats(noise(b, rounds_for(3), 0.003)));
  b.drain();
  b.check_registers("after the peel-stack overflows");
}

// events of a run, as in-round check indices by round
using EventList = std::vector<std::pair<int, std::vector<int>>>;

std::vector<Checks> events_of(int rounds, const EventList& list) {
  std::vector<Checks> events(rounds);
  for (const auto& [round, checks] : list) {
    for (int c : checks) events[round].set(c);
  }
  return events;
}

std::string bound_text(const sar::WindowOut& out) {
  return std::to_string(out.store_bound) + " at growth step " + std::to_string(out.bound_step) +
         " (E " + std::to_string(out.bound_edges) + ", V " + std::to_string(out.bound_vertices) +
         ", R " + std::to_string(out.bound_kept) + ")";
}

// store bounds of a run of two windows, window 1 with and without the carry of window 0
void report_bounds(int run, const std::vector<Checks>& events, uint32_t table) {
  sar::WindowIn first;
  first.events.assign(events.begin(), events.begin() + sar::kWindowRounds);
  first.weights = unpack_weights(table);
  sar::WindowOut head = sar::decode_window(first);
  std::printf("note: run %d window 0: %zu defects, store bound %s\n", run, head.defects.size(),
              bound_text(head).c_str());
  sar::WindowIn second;
  second.events.assign(events.begin() + sar::kHalfRounds, events.end());
  second.final_window = true;
  second.weights = unpack_weights(table);
  sar::WindowOut alone = sar::decode_window(second);
  second.carry_in = head.carry_out;
  sar::WindowOut carried = sar::decode_window(second);
  std::printf("note: run %d window 1: store bound %s with the carry of window 0, %s without\n",
              run, bound_text(carried).c_str(), bound_text(alone).c_str());
}

// two runs whose first windows peak near the 1,024 entries of the boundary-edge store
void test_edge_store_lanes(Bench& b) {
  const uint32_t tables[] = {0xB00A00E2, 0x52ED9321};
  const EventList runs[] = {
      {{0, {25, 30, 61, 66}}, {6, {57, 64}}, {7, {57, 63}}, {8, {74}}, {9, {74}},
       {10, {18, 25, 54, 60}}, {12, {7}}, {13, {7, 32, 39}}, {14, {12, 21, 27}}, {16, {5}},
       {17, {1, 5, 6, 54}}, {18, {39, 45, 54, 55, 62}}, {19, {26, 34, 41}}, {20, {31}},
       {22, {9}}, {23, {15}}, {24, {41, 43, 46}}, {25, {49}}},
      {{0, {6, 13, 68}}, {1, {41, 56, 68, 82}}, {2, {41, 56, 82}}, {4, {10, 17}},
       {11, {19, 27}}, {12, {19, 27}}, {16, {60}}, {17, {54, 56, 60}}, {18, {54, 56}},
       {19, {0, 19, 60, 72}}, {20, {0, 25, 72}}, {21, {42, 48}}, {25, {46, 62, 78}}},
  };
  b.write(kRegBudget, 0xFFFF);
  for (int run = 0; run < 2; ++run) {
    std::vector<Checks> events = events_of(39, runs[run]);
    report_bounds(run, events, tables[run]);
    b.write(kRegWeights, tables[run]);
    b.source.push(beats(events));
    b.drain();
  }
  b.check_registers("after the two runs");
}

void test_weights_rewrite(Bench& b) {
  b.traffic_from_params();
  int windows = static_cast<int>(b.test.integer("windows", 12));
  b.source.push(beats(noise(b, rounds_for(windows), b.test.real("p", 0.003))));
  int writes = static_cast<int>(b.test.integer("writes", 10));
  for (int i = 0; i < writes && !b.source.idle(); ++i) {
    b.run(200 + b.rng.below(static_cast<uint32_t>(b.test.integer("spacing", 6000))));
    uint32_t table = 0;
    for (int k = 0; k < 8; ++k) table |= (1 + b.rng.below(15)) << (4 * k);
    uint32_t strb = (i % 3 == 2) ? 1 + b.rng.below(15) : 0xF;
    b.write(kRegWeights, table, strb);
    if (i % 4 == 1) b.write(kRegWeights, table ^ 0x11111111);
  }
  b.drain();
  b.check_registers("after the rewrites");
}

void test_final_flag(Bench& b) {
  b.traffic_from_params();
  double p = b.test.real("p", 0.003);
  for (int f : {0, 12, 13, 25, 26, 38}) b.source.push(beats(noise(b, f + 1, p)));
  b.drain();
}

void test_final_long(Bench& b) {
  b.traffic_from_params();
  int windows = static_cast<int>(b.test.integer("windows", 2000));
  int rounds = 13 * (windows - 1) + 26;
  b.source.push(beats(noise(b, rounds, b.test.real("p", 0.001))));
  b.drain();
}

void test_reset_mid_stream(Bench& b) {
  b.traffic_from_params();
  double p = b.test.real("p", 0.003);
  uint32_t first = static_cast<uint32_t>(b.test.integer("first_index", 7));
  for (int round = 0; round < 3; ++round) {
    b.source.push(beats(noise(b, rounds_for(6), p)));
    if (round == 1) {
      // reset catches a record waiting on the master
      b.sink.hold(true);
      b.run_until([&] { return b.pins.m_tvalid; }, 200000, "a record before reset");
      b.run(10);
    } else {
      b.run(2000 + b.rng.below(static_cast<uint32_t>(b.test.integer("reset_after", 40000))));
    }
    b.source.clear();
    if (first != 0) {
      b.source.push(stray_beat(first));
      b.source.push(stray_beat(first + 1));
      b.source.push(stray_beat(first + 2, true));
    }
    b.source.push(beats(noise(b, rounds_for(3), p)));
    // the source offers its next beat in the first cycle after reset, whatever its pacing
    b.source.set_period(0, b.now());
    b.source.set_gaps(0, 1);
    b.reset(5);
    b.sink.hold(false);
    uint64_t released = b.now();
    bool taken_first = false;
    bool apb_done = false;
    ApbMaster::Access read;
    read.addr = kRegId;
    read.done = [&](uint32_t, bool error, uint64_t cycle) {
      apb_done = cycle == released + 1 && !error;
    };
    b.apb.push(read);
    uint64_t sent = b.source.sent;
    b.step();
    taken_first = b.source.sent == sent + 1;
    b.step();
    b.source.set_period(b.test.integer("gap", 0), b.now());
    b.source.set_gaps(b.test.real("vgap", 0.0), static_cast<int>(b.test.integer("vgap_len", 8)));
    if (!taken_first) b.fail("the beat in the first cycle after reset was not taken");
    if (!apb_done) b.fail("the APB access after reset did not complete in its access phase");
    b.drain();
    b.check_registers("after reset " + std::to_string(round));
  }
}

// reset while a window is seeding, growing or peeling, followed by a resync on the final flag
void test_reset_in_phase(Bench& b) {
  b.traffic_from_params();
  double p = b.test.real("p", 0.003);
  for (int target : {1, 2, 3, 2, 3}) {
    b.source.push(beats(noise(b, rounds_for(4), p)));
    b.run_until([&] { return b.monitor.current_phase == target; }, 400000,
                "a window in phase " + std::to_string(target));
    b.run(b.rng.below(4));
    std::printf("note: reset in phase %d\n", b.monitor.current_phase);
    b.source.clear();
    b.source.push(stray_beat(40));
    b.source.push(stray_beat(41, true));
    b.source.push(beats(noise(b, rounds_for(2), p)));
    b.reset(3);
    b.drain();
    b.check_registers("after a reset in phase " + std::to_string(target));
  }
}

// sequence error while window 1 holds the carry of window 0, with window 1 in a given phase
void test_seq_error_phases(Bench& b) {
  b.traffic_from_params();
  double p = b.test.real("p", 0.003);
  std::set<int> hit;
  const int targets[] = {1, 1, 2, 3, 4, 2, 3};
  for (size_t i = 0; i < sizeof targets / sizeof targets[0]; ++i) {
    int target = targets[i];
    uint64_t sent = b.source.sent;
    uint64_t opens = b.monitor.open_count;
    std::vector<Checks> events = noise(b, 60, p);
    int last = target == 1 ? (i == 0 ? 30 : 16) : 38;
    events.resize(last + 1);
    b.source.push(beats(events, false));
    wait_taken(b, sent + last + 1);
    if (target != 1) {
      b.run_until([&] { return b.monitor.open_count >= opens + 2; }, 200000, "window 1 to open");
      b.run_until([&] { return b.monitor.current_phase == target; }, 200000,
                  "window 1 in phase " + std::to_string(target));
    }
    b.source.push(stray_beat(last + 5));
    uint64_t before = b.source.sent;
    b.run_until([&] { return b.source.sent > before; }, 100000, "the breaking beat");
    hit.insert(b.monitor.current_phase);
    std::printf("note: sequence error %zu taken in phase %d\n", i, b.monitor.current_phase);

    // a new run while the master is stalled
    b.sink.hold(true);
    b.source.push(beats(noise(b, rounds_for(2), p)));
    b.run(static_cast<uint64_t>(b.test.integer("stall", 20000)));
    b.drain();
  }
  for (int phase : {1, 2, 3}) {
    if (!hit.count(phase)) b.fail("no sequence error landed in phase " + std::to_string(phase));
  }
  b.check_registers("after the sequence errors");
}

// a sequence error while a ready window waits for its record slot keeps the carry it receives
void test_carry_on_error(Bench& b) {
  b.traffic_from_params();
  std::vector<Checks> events(52);
  for (int check : {5, 40, 77}) flip_edge(events, 25, kTimeBase + check);
  b.sink.hold(true);
  uint64_t sent = b.source.sent;
  b.source.push(beats(events, false));
  wait_taken(b, sent + events.size());
  b.run(static_cast<uint64_t>(b.test.integer("stall", 20000)));
  b.source.push(stray_beat(53));
  b.run(static_cast<uint64_t>(b.test.integer("stall", 20000)));
  b.sink.hold(false);
  b.source.push(beats(noise(b, rounds_for(2), b.test.real("p", 0.001))));
  b.drain();
}

void test_run_restart(Bench& b) {
  b.traffic_from_params();
  double p = b.test.real("p", 0.003);
  for (int broken : {5, 13, 25, 26, 38, 40, 64}) {
    std::vector<Checks> events = noise(b, broken + 1, p);
    b.source.push(beats(events, false));
  }
  b.source.push(beats(noise(b, rounds_for(3), p)));
  b.drain();
  b.check_registers("after the restarts");
}

void test_overflow_before_ready(Bench& b) {
  b.traffic_from_params();
  std::vector<Checks> first(21);
  all_events(first, 0, 6);
  b.source.push(beats(first));
  std::vector<Checks> second = noise(b, 36, 0.001);
  all_events(second, 26, 32);
  b.source.push(beats(second));
  b.source.push(beats(noise(b, rounds_for(2), 0.003)));
  b.drain();
  report_store_failures(b, 2);
}

void test_budget_writes(Bench& b) {
  bool error = false;
  for (uint32_t value : {0u, 1u, 32u, 31u, 33u, 0xFFFFu, 0x12345u, 7000u}) {
    b.write(kRegBudget, value, 0xF, &error);
    b.read(kRegBudget);
  }
  b.write(kRegBudget, 0, 0x1);
  b.read(kRegBudget);
  b.write(kRegBudget, 0x0005, 0x1);
  b.read(kRegBudget);
  b.write(kRegBudget, 0xFFFF0000, 0xC);
  b.read(kRegBudget);
  b.write(kRegBudget, 0x00000000, 0x3);
  b.expect_read(kRegBudget, 32, "budget write of 0 under strobes");
  b.write(kRegBudget, 1);
  b.expect_read(kRegBudget, 32, "budget write of 1");
  b.write(kRegBudget, 32);
  b.expect_read(kRegBudget, 32, "budget write of 32");

  // traffic with the smallest budget, then the reset value
  b.traffic_from_params();
  b.source.push(beats(noise(b, rounds_for(3), 0.003)));
  b.drain();
  b.write(kRegBudget, kBudgetReset);
  b.source.push(beats(noise(b, rounds_for(2), 0.003)));
  b.drain();
  b.check_registers("after the budget writes");
}

void test_boundary_qubit(Bench& b) {
  b.traffic_from_params();
  std::vector<Checks> events(rounds_for(8));
  int round = 1;
  for (int r = 0; r < 13; ++r) {
    for (int c : {0, 12}) {
      flip_edge(events, round, qubit(r, c));
      round += 4;
    }
  }
  b.source.push(beats(events));
  b.drain();
}

void test_output_stall(Bench& b) {
  b.traffic_from_params();
  b.source.push(beats(noise(b, rounds_for(static_cast<int>(b.test.integer("windows", 12))),
                            b.test.real("p", 0.003))));
  b.run(static_cast<uint64_t>(b.test.integer("stall_at", 30000)));
  b.sink.stall_for(static_cast<uint64_t>(b.test.integer("stall_for", 100000)));
  b.run(static_cast<uint64_t>(b.test.integer("stall_for", 100000)));
  b.drain();
  b.check_registers("after the stall");
}

void test_random(Bench& b) {
  b.traffic_from_params();
  int windows = static_cast<int>(b.test.integer("windows", 30));
  int runs = static_cast<int>(b.test.integer("runs", 1));
  for (int i = 0; i < runs; ++i) {
    b.source.push(beats(noise(b, rounds_for(windows), b.test.real("p", 0.001))));
  }
  b.drain();
  b.check_registers("after the traffic");
}

void test_back_to_back(Bench& b) {
  if (b.test.integer("gap", 0) != 0 || b.test.has("vgap")) {
    throw Failure("back_to_back takes no gaps");
  }
  test_random(b);
}

void test_ram_random(Bench& b) {
  auto& args = b.test.plusargs;
  if (std::find(args.begin(), args.end(), "+sar_ram_random") == args.end()) {
    throw Failure("ram_random needs +sar_ram_random");
  }
  test_random(b);
}

void test_budget_expiry(Bench& b) {
  b.traffic_from_params();
  double p = b.test.real("p", 0.01);
  for (uint32_t budget : {32u, 60u, 120u, 400u, 1000u}) {
    b.write(kRegBudget, budget);
    b.source.push(beats(noise(b, rounds_for(4), p)));
    b.run(3000);
  }
  b.drain();

  // budgets that run out while growth or peeling are in flight
  for (uint32_t budget = 200; budget <= 1400; budget += 100) {
    b.write(kRegBudget, budget);
    b.source.push(beats(noise(b, rounds_for(2), b.test.real("p_sweep", 0.004))));
    b.drain();
  }
  b.write(kRegBudget, kBudgetReset);
  b.source.push(beats(noise(b, rounds_for(2), p)));
  b.drain();
  if (b.board.causes[sar::kBudget] == 0) b.fail("no window ran out of its budget");
  std::set<int> phases;
  for (const auto& [cause, phase] : b.monitor.aborts) {
    if (cause == sar::kBudget) phases.insert(phase);
  }
  for (int phase : {1, 2, 3}) {
    if (!phases.count(phase)) {
      b.fail("no window ran out of its budget in phase " + std::to_string(phase));
    }
  }
  b.check_registers("after the budget failures");
}

void test_csr_access(Bench& b) {
  bool error = false;
  b.expect_read(kRegStatus, 0x1, "STATUS after reset");
  for (uint32_t addr = kRegId; addr < kRegEnd; addr += 4) b.read(addr);
  for (uint32_t addr : {0x080u, 0x0FCu, 0x400u, 0xFFCu}) {
    b.read(addr);
    b.write(addr, 0xFFFFFFFF);
  }
  for (uint32_t addr : {0x000u, 0x008u, 0x014u, 0x018u, 0x020u, 0x038u, 0x040u, 0x07Cu}) {
    b.write(addr, 0xA5A5A5A5, 0xF, &error);
    b.read(addr);
  }
  // paddr[1:0] are ignored
  b.write(kRegWeights | 0x3, 0x12345678);
  b.expect_read(kRegWeights | 0x1, 0x12345678, "WEIGHTS through an unaligned address");
  for (uint32_t strb = 0; strb < 16; ++strb) {
    b.write(kRegWeights, 0x9ABCDEF0 ^ (strb * 0x11111111u), strb);
    b.read(kRegWeights);
  }
  b.write(kRegCtrl, 0xFFFFFFFE);
  b.expect_read(kRegCtrl, 0xF00, "CTRL with every bit written");
  b.write(kRegCtrl, 0x00000301, 0x1);
  b.read(kRegCtrl);
  b.write(kRegCtrl, 0x00000500, 0x2);
  b.read(kRegCtrl);
  b.write(kRegCtrl, 0);
  b.write(kRegWeights, kWeightsReset);
  b.expect_read(kRegActiveWeights, kWeightsReset, "ACTIVE_WEIGHTS before any opening");
  b.check_registers("after register accesses");

  // the pending table takes effect at the next opening and the generation moves once
  b.write(kRegWeights, 0x77777777);
  b.write(kRegWeights, 0x66666666);
  b.expect_read(kRegActiveWeights, kWeightsReset, "ACTIVE_WEIGHTS while a table is pending");
  b.source.push(beats(noise(b, 1, 0.003)));
  b.drain();
  b.expect_read(kRegActiveWeights, 0x66666666, "ACTIVE_WEIGHTS after the opening");
  b.check_registers("after one window");
}

void test_counters(Bench& b) {
  b.traffic_from_params();
  double p = b.test.real("p", 0.003);
  for (int pass = 0; pass < 2; ++pass) {
    b.write(kRegCtrl, static_cast<uint32_t>(pass ? 3 : 7) << 8);
    b.source.push(beats(noise(b, rounds_for(6), p)));
    b.source.push(stray_beat(3));
    b.source.push(stray_beat(4, true));
    b.source.push(beats(noise(b, 30, p), false));
    b.source.push(beats(noise(b, 14, p)));
    std::vector<Checks> heavy(20);
    all_events(heavy, 0, 6);
    b.source.push(beats(heavy));
    b.drain();
    b.check_registers("counters, pass " + std::to_string(pass));
    b.write(kRegCtrl, (static_cast<uint32_t>(pass ? 3 : 7) << 8) | 1);
    b.check_registers("after CLEAR, pass " + std::to_string(pass));
  }
}

void test_latency_saturation(Bench& b) {
  b.write(kRegCtrl, 12u << 8);
  b.sink.hold(true);
  b.source.push(beats(noise(b, 1, 0.003)));
  b.source.push(beats(noise(b, 1, 0.003)));
  b.run(70000);
  b.sink.hold(false);
  b.drain();
  b.expect_read(kRegLatMax, kLatencyMax, "LAT_MAX after a stall past 65,535 cycles");
  b.expect_read(kRegHist + 60, 2, "histogram bin 15 after saturated latencies");
  b.check_registers("after saturation");
}

// releases the stalled master for one record at a time and checks LAT_LAST after each
void release_one_by_one(Bench& b, int records, const std::string& what) {
  for (int i = 0; i < records; ++i) {
    uint64_t taken = b.records_taken;
    b.sink.hold(false);
    b.run_until([&] { return b.records_taken > taken; }, 100000,
                what + " record " + std::to_string(i));
    b.sink.hold(true);
    b.run(40);
    b.expect_read(kRegLatLast, static_cast<uint32_t>(b.board.latencies().back()),
                  what + ", LAT_LAST of record " + std::to_string(i));
  }
  b.drain();
}

void test_timestamp_queue(Bench& b) {
  b.sink.hold(true);
  for (int i = 0; i < 5; ++i) b.source.push(beats(noise(b, 1, 0.01)));
  wait_taken(b, 5, 200000);
  b.run(5000);
  uint32_t generation = static_cast<uint32_t>(b.board.csr().generation) << 8;
  b.expect_read(kRegStatus, 0x00023000u | generation,
                "STATUS with three slots held and two records queued");
  release_one_by_one(b, 5, "five runs");

  // a sixth beat is taken and waits in ingest for a slot, a seventh is not
  b.sink.hold(true);
  uint64_t sent = b.source.sent;
  for (int i = 0; i < 7; ++i) b.source.push(beats(noise(b, 1, 0.01)));
  wait_taken(b, sent + 6, 200000);
  b.run(5000);
  if (b.source.sent != sent + 6) {
    b.fail("with five windows waiting on the stalled master, " +
           std::to_string(b.source.sent - sent) + " one-round runs were taken, expected 6");
  }
  release_one_by_one(b, 7, "seven runs");
  b.check_registers("after the one-round runs");
}

// a record waits on the stalled master; the access phase of an APB access meets its handshake
void access_with_record(Bench& b, ApbMaster::Access access) {
  b.sink.hold(true);
  b.source.push(beats(noise(b, 1, 0.003)));
  b.run_until([&] { return b.pins.m_tvalid; }, 100000, "a waiting record");
  b.run(50);
  uint64_t taken = b.records_taken;
  b.apb.push(access);
  b.step();
  b.sink.hold(false);
  b.step();
  b.sink.hold(true);
  if (b.records_taken != taken + 1 || !b.apb.idle()) {
    b.fail("the record and the APB access did not meet in one cycle");
  }
  b.run(40);
}

void test_counter_races(Bench& b) {
  b.source.push(beats(noise(b, rounds_for(2), 0.003)));
  b.drain();

  uint32_t seen = 0;
  ApbMaster::Access read;
  read.addr = kRegCntRecords;
  read.done = [&](uint32_t rdata, bool, uint64_t) { seen = rdata; };
  uint32_t before = static_cast<uint32_t>(b.board.csr().records);
  access_with_record(b, read);
  if (seen != before) {
    b.fail("CNT_RECORDS read in the cycle of its increment returned " + std::to_string(seen) +
           ", expected " + std::to_string(before));
  }
  b.check_registers("after a read in the increment cycle");

  ApbMaster::Access clear;
  clear.write = true;
  clear.addr = kRegCtrl;
  clear.data = 1;
  access_with_record(b, clear);
  b.check_registers("after CLEAR in the cycle of an increment");
  b.drain();
}

// a WEIGHTS and BUDGET write whose access phase is the cycle of an opening
void test_open_write_race(Bench& b) {
  int64_t delay = -1;
  for (int attempt = 0; attempt < 3; ++attempt) {
    b.sink.hold(true);
    uint64_t target = b.source.sent + 3;
    for (int i = 0; i < 3; ++i) b.source.push(beats(noise(b, 1, 0.003)));
    wait_taken(b, target, 100000);
    b.run(3000);
    uint64_t opens = b.monitor.open_count;
    uint64_t release = b.now();
    uint32_t table = 0x11111111u * static_cast<uint32_t>(attempt + 2);
    ApbMaster::Access write;
    write.write = true;
    write.addr = attempt == 1 ? kRegBudget : kRegWeights;
    write.data = attempt == 1 ? 500 + attempt : table;
    uint64_t access_cycle = 0;
    write.done = [&](uint32_t, bool, uint64_t cycle) { access_cycle = cycle; };
    if (delay == 1) b.apb.push(write);
    b.sink.hold(false);
    b.step();
    b.sink.hold(true);
    for (int64_t i = 1; delay > 1 && i < delay - 1; ++i) b.step();
    if (delay > 1) b.apb.push(write);
    b.run_until([&] { return b.monitor.open_count > opens; }, 100000, "the waiting window to open");
    uint64_t opened = b.monitor.last_open;
    if (delay < 0) {
      delay = static_cast<int64_t>(opened - release);
      std::printf("note: a window opens %lld cycles after a record leaves a full queue\n",
                  static_cast<long long>(delay));
      if (delay < 1) throw Failure("a window opened in the cycle the output queue had no room");
    } else {
      b.run(10);
      if (access_cycle != opened) {
        b.fail("the write landed in cycle " + std::to_string(access_cycle) +
               " and the opening in cycle " + std::to_string(opened));
      }
      uint32_t pending = b.read(kRegStatus) & 0x30u;
      if (pending != (attempt == 1 ? 0x20u : 0x10u)) {
        b.fail("STATUS pending bits 0x" + std::to_string(pending >> 4) +
               " after a write in the opening cycle");
      }
    }
    b.drain();
    b.source.push(beats(noise(b, 1, 0.003)));
    b.drain();
    b.check_registers("after the opening race, attempt " + std::to_string(attempt));
  }
}

// runs of random length, broken runs, stray beats, register writes, stalls and resets
void test_chaos(Bench& b) {
  b.traffic_from_params();
  double p = b.test.real("p", 0.003);
  int runs = static_cast<int>(b.test.integer("runs", 40));
  bool resets = b.test.integer("resets", 1) != 0;
  for (int i = 0; i < runs; ++i) {
    int kind = static_cast<int>(b.rng.below(10));
    int length = 1 + static_cast<int>(b.rng.below(90));
    b.source.push(beats(noise(b, length, p), kind < 6));
    if (kind == 6) b.source.push(stray_beat(length + 3));
    if (kind == 7) {
      b.source.push(stray_beat(5 + b.rng.below(100)));
      b.source.push(stray_beat(5 + b.rng.below(100), true));
    }
    b.run_until([&] { return b.source.queued() < 20; }, 2000000, "the source to empty");
    switch (b.rng.below(12)) {
      case 0: {
        uint32_t table = 0;
        for (int k = 0; k < 8; ++k) table |= b.rng.below(16) << (4 * k);
        b.write(kRegWeights, table, b.rng.chance(0.3) ? 1 + b.rng.below(15) : 0xF);
        break;
      }
      case 1:
        b.write(kRegBudget, 200 + b.rng.below(8000));
        break;
      case 2:
        b.sink.stall_for(1 + b.rng.below(20000));
        break;
      case 3:
        if (resets) {
          b.run(b.rng.below(2000));
          b.source.clear();
          b.reset(1 + static_cast<int>(b.rng.below(6)));
        }
        break;
      default:
        break;
    }
    b.run(b.rng.below(3000));
  }
  b.source.push(beats(noise(b, 14, p)));
  b.drain();
  b.check_registers("after the mixed traffic");
}

// performance

double percentile(std::vector<uint64_t> values, double fraction) {
  if (values.empty()) return 0;
  std::sort(values.begin(), values.end());
  size_t rank = static_cast<size_t>(std::ceil(fraction * values.size()));
  return static_cast<double>(values[std::max<size_t>(rank, 1) - 1]);
}

void test_perf_stream(Bench& b) {
  b.traffic_from_params();
  int windows = static_cast<int>(b.test.integer("windows", 2000));
  double p = b.test.real("p", 0.001);
  std::string tag = b.test.text("tag", "p" + std::to_string(p));
  int rounds = 13 * (windows - 1) + 26;
  b.source.push(beats(noise(b, rounds, p)));
  b.drain();

  const std::vector<uint64_t>& latencies = b.board.latencies();
  uint64_t records = b.board.records;
  uint64_t budget = b.board.causes[sar::kBudget];
  b.figure(tag + "_windows", std::to_string(records), std::to_string(windows),
           records == static_cast<uint64_t>(windows));
  b.figure(tag + "_lost_rounds", std::to_string(b.source.lost), "0", b.source.lost == 0);
  b.figure(tag + "_max_beat_wait", std::to_string(b.source.max_late),
           "<" + std::to_string(b.test.integer("gap", 575)), b.source.lost == 0);
  b.figure(tag + "_budget_failures", std::to_string(budget), "0", budget == 0);
  if (b.test.has("latency_target")) {
    uint64_t target = static_cast<uint64_t>(b.test.integer("latency_target", 2300));
    double p999 = percentile(latencies, 0.999);
    char text[32];
    std::snprintf(text, sizeof text, "%.0f", p999);
    b.figure(tag + "_latency_p99.9", text, "<=" + std::to_string(target), p999 <= target);
    std::snprintf(text, sizeof text, "%.0f", percentile(latencies, 0.5));
    b.figure(tag + "_latency_median", text, "-", true);
  }
  b.figure(tag + "_model_mismatches", std::to_string(b.board.errors.size()), "0",
           b.board.errors.empty());
}

void test_perf_noise(Bench& b) {
  b.traffic_from_params();
  int windows = static_cast<int>(b.test.integer("windows", 2000));
  double p = b.test.real("p", 0.01);
  std::string tag = b.test.text("tag", "noise");
  b.source.push(beats(noise(b, 13 * (windows - 1) + 26, p)));
  b.drain();
  uint64_t records = b.board.records;
  char text[32];
  std::snprintf(text, sizeof text, "%.4f",
                records ? static_cast<double>(b.board.failed_records) / records : 0.0);
  b.figure(tag + "_windows", std::to_string(records), std::to_string(windows),
           records == static_cast<uint64_t>(windows));
  b.figure(tag + "_model_mismatches", std::to_string(b.board.errors.size()), "0",
           b.board.errors.empty());
  std::printf("figure: %s_failed_fraction %s - INFO\n", tag.c_str(), text);
}

Register tie_boundary("tie_boundary", test_tie_boundary);
Register commit_straddle("commit_straddle", test_commit_straddle);
Register empty_window("empty_window", test_empty_window);
Register edge_store_overflow("edge_store_overflow", test_edge_store_overflow);
Register defect_store_overflow("defect_store_overflow", test_defect_store_overflow);
Register peel_stack_overflow("peel_stack_overflow", test_peel_stack_overflow);
Register edge_store_lanes("edge_store_lanes", test_edge_store_lanes);
Register weights_rewrite("weights_rewrite", test_weights_rewrite);
Register final_flag("final_flag", test_final_flag);
Register final_long("final_long", test_final_long);
Register reset_mid_stream("reset_mid_stream", test_reset_mid_stream);
Register seq_error_phases("seq_error_phases", test_seq_error_phases);
Register reset_in_phase("reset_in_phase", test_reset_in_phase);
Register run_restart("run_restart", test_run_restart);
Register carry_on_error("carry_on_error", test_carry_on_error);
Register overflow_before_ready("overflow_before_ready", test_overflow_before_ready);
Register budget_writes("budget_writes", test_budget_writes);
Register boundary_qubit("boundary_qubit", test_boundary_qubit);
Register output_stall("output_stall", test_output_stall);
Register random_traffic("random", test_random);
Register back_to_back("back_to_back", test_back_to_back);
Register ram_random("ram_random", test_ram_random);
Register budget_expiry("budget_expiry", test_budget_expiry);
Register csr_access("csr_access", test_csr_access);
Register counters("counters", test_counters);
Register latency_saturation("latency_saturation", test_latency_saturation);
Register timestamp_queue("timestamp_queue", test_timestamp_queue);
Register counter_races("counter_races", test_counter_races);
Register open_write_race("open_write_race", test_open_write_race);
Register chaos("chaos", test_chaos);
Register perf_stream("perf_stream", test_perf_stream);
Register perf_noise("perf_noise", test_perf_noise);

}  // namespace
}  // namespace top

#include <algorithm>
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "sar_model.h"
#include "sar_sampler.h"

using namespace sar;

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

constexpr int kE = kEdgesPerRound;

int vertex(int t, int row, int slot) { return kChecks * t + 6 * row + slot; }
int check(int row, int slot) { return 6 * row + slot; }
int qubit(int r, int c) { return 13 * r + c; }
int spacelike(int t, int q) { return kE * t + q; }
int timelike(int t, int c) { return kE * t + 169 + c; }
int diagonal(int t, int c) { return kE * t + 253 + c; }

Weights flat(int w) {
  Weights table;
  table.fill(uint8_t(w));
  return table;
}

Flips flips_of(std::initializer_list<int> qubits) {
  Flips mask;
  for (int q : qubits) mask.set(q);
  return mask;
}

std::string list(const std::vector<int>& values) {
  std::string text = "{";
  for (size_t i = 0; i < values.size(); ++i) text += (i ? " " : "") + std::to_string(values[i]);
  return text + "}";
}

WindowIn window_of(const std::vector<int>& defects, int rounds = kWindowRounds, bool final_window = false) {
  WindowIn in;
  in.events = events_from_defects(rounds, defects);
  in.final_window = final_window;
  in.weights = flat(8);
  return in;
}

// lattice

void test_lattice() {
  // per-round edge counts of a bulk round
  int space_pair = 0, space_boundary = 0, time = 0, diag_pair = 0, diag_boundary = 0;
  int classes[kClasses] = {};
  for (int k = 0; k < kE; ++k) {
    Edge e;
    if (!edge_of(kE * 5 + k, kWindowRounds, true, &e)) continue;
    ++classes[e.cls];
    bool boundary = e.b == kBoundary;
    if (k < 169) (boundary ? space_boundary : space_pair)++;
    else if (k < 253) time++;
    else (boundary ? diag_boundary : diag_pair)++;
  }
  expect(space_pair == 143 && space_boundary == 26 && time == 84 && diag_pair == 77 && diag_boundary == 7,
         "lattice edge counts per round",
         std::to_string(space_pair) + " " + std::to_string(space_boundary) + " " + std::to_string(time) + " " +
             std::to_string(diag_pair) + " " + std::to_string(diag_boundary));
  expect(classes[0] + classes[1] == 143 && classes[2] == 13 && classes[3] == 13 && classes[4] == 84 &&
             classes[5] == 77 && classes[6] == 7 && classes[7] == 0,
         "lattice class counts per round");

  // the open top leads the last round's timelike and diagonal edges to the boundary
  int top_boundary = 0;
  for (int k = 169; k < kE; ++k) {
    Edge e;
    if (edge_of(kE * 25 + k, kWindowRounds, true, &e) && e.b == kBoundary) ++top_boundary;
  }
  expect(top_boundary == 168, "open top edges to the boundary", std::to_string(top_boundary));
  for (int rounds : {1, 14, 26}) {
    int present = 0;
    for (int k = 0; k < kE; ++k) present += edge_of(kE * (rounds - 1) + k, rounds, false, nullptr);
    expect(present == 169, "closed top keeps spacelike edges only, K = " + std::to_string(rounds));
    expect(!edge_of(kE * rounds, rounds, false, nullptr), "no edge above the window, K = " + std::to_string(rounds));
  }

  // weights of the checks and data qubits in at most two checks
  std::vector<int> checks_per_qubit(kQubits, 0);
  bool weights_ok = true;
  for (int c = 0; c < kChecks; ++c) {
    int spacelike_count = 0;
    for (int addr : incident_edges(c, 1, false)) {
      Edge e;
      edge_of(addr, 1, false, &e);
      if (e.k < 169) {
        ++spacelike_count;
        ++checks_per_qubit[e.qubit];
      }
    }
    int row = c / 6;
    int want = (row == 0 || row == 13) ? 2 : 4;
    if (spacelike_count != want) weights_ok = false;
  }
  expect(weights_ok, "check weights two on rows 0 and 13, four elsewhere");
  int boundary_qubits = 0;
  bool qubits_ok = true;
  for (int q = 0; q < kQubits; ++q) {
    int c = q % 13;
    bool edge_column = c == 0 || c == 12;
    boundary_qubits += checks_per_qubit[q] == 1;
    if (checks_per_qubit[q] != (edge_column ? 1 : 2)) qubits_ok = false;
  }
  expect(qubits_ok && boundary_qubits == 26, "boundary qubits are columns 0 and 12");

  // hook partners: the diagonal edge runs between the two checks of the hook qubit
  bool hook_ok = true;
  int no_partner = 0;
  for (int c = 0; c < kChecks; ++c) {
    Edge d, s;
    edge_of(diagonal(0, c), 2, false, &d);
    edge_of(spacelike(0, d.qubit), 2, false, &s);
    if (d.b == kBoundary) {
      ++no_partner;
      if (s.b != kBoundary || s.a != c || c % 6 != 0 || (c / 6) % 2 != 0) hook_ok = false;
    } else {
      int partner = d.b - kChecks;
      bool pair = (s.a == c && s.b == partner) || (s.b == c && s.a == partner);
      if (!pair) hook_ok = false;
    }
  }
  expect(hook_ok && no_partner == 7, "hook partner is the other check of the hook qubit");
  {
    Edge d;
    edge_of(diagonal(3, check(11, 2)), 26, true, &d);
    expect(d.b == vertex(4, 12, 2) && d.cls == 5 && d.qubit == qubit(11, 5), "hook partner of (11, 2)");
    edge_of(diagonal(3, check(13, 2)), 26, true, &d);
    expect(d.b == vertex(4, 12, 2) && d.qubit == qubit(12, 5), "hook partner of (13, 2)");
    edge_of(diagonal(3, check(12, 2)), 26, true, &d);
    expect(d.b == vertex(4, 13, 1) && d.qubit == qubit(12, 4), "hook partner of (12, 2)");
    edge_of(diagonal(3, check(4, 0)), 26, true, &d);
    expect(d.b == kBoundary && d.cls == 6 && d.qubit == qubit(4, 0), "no hook partner for (4, 0)");
  }

  // incident lists of every shape
  std::vector<std::pair<int, bool>> shapes = {{26, true}};
  for (int k = 1; k <= 26; ++k) shapes.push_back({k, false});
  int worst = 0;
  bool ascending = true, mutual = true, own = true;
  for (auto shape : shapes) {
    int rounds = shape.first;
    bool open = shape.second;
    std::vector<std::vector<int>> lists(kChecks * rounds);
    for (int v = 0; v < kChecks * rounds; ++v) {
      lists[v] = incident_edges(v, rounds, open);
      worst = std::max(worst, int(lists[v].size()));
      if (!std::is_sorted(lists[v].begin(), lists[v].end()) ||
          std::adjacent_find(lists[v].begin(), lists[v].end()) != lists[v].end())
        ascending = false;
      for (int addr : lists[v]) {
        Edge e;
        if (!edge_of(addr, rounds, open, &e) || (e.a != v && e.b != v)) own = false;
      }
    }
    for (int addr = 0; addr < kE * rounds; ++addr) {
      Edge e;
      if (!edge_of(addr, rounds, open, &e)) continue;
      for (int end : {e.a, e.b}) {
        if (end == kBoundary) continue;
        if (!std::binary_search(lists[end].begin(), lists[end].end(), addr)) mutual = false;
      }
    }
  }
  expect(worst == 9, "largest degree is nine", std::to_string(worst));
  expect(ascending, "incident lists ascending");
  expect(mutual, "every edge is incident to both check endpoints");
  expect(own, "incident lists hold only the vertex's edges");
  {
    // vertex (t, 12, 2) in the bulk has all nine
    std::vector<int> want = {timelike(3, check(12, 2)), diagonal(3, check(11, 2)), diagonal(3, check(13, 2)),
                             spacelike(4, qubit(11, 4)), spacelike(4, qubit(11, 5)), spacelike(4, qubit(12, 4)),
                             spacelike(4, qubit(12, 5)), timelike(4, check(12, 2)), diagonal(4, check(12, 2))};
    expect(incident_edges(vertex(4, 12, 2), 26, true) == want, "incident order of (4, 12, 2)",
           list(incident_edges(vertex(4, 12, 2), 26, true)));
  }
}

// packing

void test_packing() {
  Beat beat;
  beat.meas.set(0);
  beat.meas.set(83);
  beat.final_flag = true;
  beat.index = 0xDEADBEEF;
  auto words = beat.pack();
  expect(words[0] == 1 && words[1] == 0 && words[2] == ((1u << 19) | (1u << 20)) && words[3] == 0xDEADBEEF,
         "beat packing");
  Beat back = Beat::unpack(words.data());
  expect(back.meas == beat.meas && back.final_flag && back.index == beat.index, "beat unpack");

  Record record;
  record.flips.set(0);
  record.flips.set(168);
  record.observable = true;
  record.failed = true;
  record.cause = kPeel;
  record.final_window = true;
  record.last = true;
  record.generation = 9;
  record.first_round = 0x12345678;
  record.rounds = 26;
  auto rw = record.pack();
  uint32_t w5 = (1u << 8) | (1u << 9) | (1u << 10) | (4u << 11) | (1u << 14) | (1u << 15) | (9u << 16) |
                (0x678u << 20);
  uint32_t w6 = 0x12345u | (26u << 20);
  expect(rw[0] == 1 && rw[5] == w5 && rw[6] == w6 && rw[7] == 0, "record packing");
  Record again = Record::unpack(rw.data());
  expect(again.pack() == rw && again.flips == record.flips && again.first_round == record.first_round &&
             again.rounds == 26 && again.cause == kPeel && again.generation == 9,
         "record unpack");
  rw[7] = 0x80000000u;
  expect(Record::unpack(rw.data()).reserved == (uint64_t(1) << 38), "record reserved bits");
}

// hand-made windows

void test_windows() {
  {
    WindowOut out = decode_window(window_of({}));
    expect(out.defects.empty() && out.correction.empty() && out.flips.none() && !out.observable &&
               out.carry_out.none() && out.steps == 0 && !out.failed(),
           "empty window");
  }
  {
    // qubit (6, 6) lies in checks (6, 3) and (7, 2)
    WindowIn in = window_of({vertex(3, 6, 3), vertex(3, 7, 2)});
    WindowOut out = decode_window(in);
    expect(out.correction == std::vector<int>{spacelike(3, qubit(6, 6))} && out.flips == flips_of({qubit(6, 6)}) &&
               !out.observable && out.steps == 1,
           "spacelike error in the bulk", list(out.correction));
    expect(incidence_check(in, out.correction).empty(), "spacelike error incidence");
  }
  {
    // qubit (4, 0) lies in check (4, 0) only; the first grown boundary edge in incident order is (3, 0)
    WindowIn in = window_of({vertex(5, 4, 0)});
    WindowOut out = decode_window(in);
    expect(out.correction == std::vector<int>{spacelike(5, qubit(3, 0))} && out.observable &&
               out.flips == flips_of({qubit(3, 0)}),
           "column-0 boundary error flips the observable", list(out.correction));
  }
  {
    WindowOut out = decode_window(window_of({vertex(4, 6, 3), vertex(5, 6, 3)}));
    expect(out.correction == std::vector<int>{timelike(4, check(6, 3))} && out.flips.none() && out.carry_out.none(),
           "measurement error", list(out.correction));
  }
  {
    // check (6, 3) has hook qubit (6, 6) and partner (7, 2)
    WindowOut out = decode_window(window_of({vertex(4, 6, 3), vertex(5, 7, 2)}));
    expect(out.correction == std::vector<int>{diagonal(4, check(6, 3))} && out.flips == flips_of({qubit(6, 6)}),
           "hook error", list(out.correction));
  }
  {
    // (2, 0) and (4, 0) are two edges apart and one edge each from the boundary
    WindowIn in = window_of({vertex(6, 2, 0), vertex(6, 4, 0)});
    WindowOut out = decode_window(in);
    expect(out.correction == std::vector<int>{spacelike(6, qubit(2, 1)), spacelike(6, qubit(3, 1))} &&
               !out.observable,
           "tie between pairing and the boundary", list(out.correction));
    expect(incidence_check(in, out.correction).empty(), "tie incidence");
  }
  {
    // a lighter boundary class sends both defects to the boundary
    WindowIn in = window_of({vertex(6, 2, 0), vertex(6, 4, 0)});
    in.weights[2] = 3;
    WindowOut out = decode_window(in);
    expect(out.correction == std::vector<int>{spacelike(6, qubit(1, 0)), spacelike(6, qubit(3, 0))} &&
               !out.observable,
           "light boundary class", list(out.correction));
  }
  {
    // zero weights grow in the step that offers them
    WindowIn in = window_of({vertex(3, 6, 3), vertex(3, 7, 2)});
    in.weights = flat(0);
    WindowOut out = decode_window(in);
    expect(incidence_check(in, out.correction).empty() && out.steps >= 1, "zero weights");
  }
  {
    // a measurement error across the commit line is carried into the next window
    WindowIn in = window_of({vertex(12, 6, 3), vertex(13, 6, 3)});
    WindowOut out = decode_window(in);
    Checks carry;
    carry.set(check(6, 3));
    expect(out.correction == std::vector<int>{timelike(12, check(6, 3))} && out.flips.none() && out.carry_out == carry,
           "carry across the commit line", list(out.correction));
    WindowIn next = window_of({vertex(0, 6, 3)});
    next.carry_in = out.carry_out;
    WindowOut after = decode_window(next);
    expect(after.defects.empty() && after.correction.empty(), "carry cancels the next window's event");
  }
  {
    // a hook error across the commit line carries to the partner
    WindowOut out = decode_window(window_of({vertex(12, 6, 3), vertex(13, 7, 2)}));
    Checks carry;
    carry.set(check(7, 2));
    expect(out.flips == flips_of({qubit(6, 6)}) && out.carry_out == carry, "hook carry across the commit line");
  }
  {
    // a correction above the commit line changes nothing
    WindowOut out = decode_window(window_of({vertex(13, 6, 3), vertex(13, 7, 2)}));
    expect(!out.correction.empty() && out.flips.none() && out.carry_out.none(), "uncommitted correction");
  }
  {
    // a cluster straddling the commit line
    WindowIn in = window_of({vertex(11, 6, 3), vertex(14, 6, 3)});
    WindowOut out = decode_window(in);
    Checks carry;
    carry.set(check(6, 3));
    std::vector<int> want = {timelike(11, check(6, 3)), timelike(12, check(6, 3)), timelike(13, check(6, 3))};
    expect(out.correction == want && out.flips.none() && out.carry_out == carry, "cluster straddling the commit line",
           list(out.correction));
  }
  {
    // final windows
    WindowIn k1 = window_of({vertex(0, 0, 0)}, 1, true);
    WindowOut out = decode_window(k1);
    expect(out.correction == std::vector<int>{spacelike(0, qubit(0, 0))} && out.observable, "final window K = 1",
           list(out.correction));
    WindowIn k14 = window_of({vertex(13, 6, 3), vertex(13, 7, 2)}, 14, true);
    out = decode_window(k14);
    expect(out.flips == flips_of({qubit(6, 6)}) && out.carry_out.none(), "final window K = 14 commits its top round");
    WindowIn k14t = window_of({vertex(12, 6, 3), vertex(13, 6, 3)}, 14, true);
    out = decode_window(k14t);
    expect(out.correction == std::vector<int>{timelike(12, check(6, 3))} && out.carry_out.none(),
           "final window hands on no carry");
    WindowIn k26 = window_of({vertex(25, 0, 0)}, 26, true);
    out = decode_window(k26);
    expect(out.correction == std::vector<int>{spacelike(25, qubit(0, 0))} && out.observable, "final window K = 26",
           list(out.correction));
    WindowIn k26o = window_of({vertex(25, 0, 0)}, 26, false);
    out = decode_window(k26o);
    expect(out.correction.size() == 1 && out.flips.none(), "open top takes the defect to the boundary",
           list(out.correction));
  }
  {
    std::vector<int> many;
    for (int v = 0; v < 513; ++v) many.push_back(v);
    WindowOut out = decode_window(window_of(many));
    expect(out.defect_overflow && out.failed() && out.correction.empty() && out.flips.none(), "defect store overflow");
    many.pop_back();
    out = decode_window(window_of(many));
    expect(!out.defect_overflow && out.store_overflow, "512 defects fit, edge store demand overflows",
           std::to_string(out.store_demand));
  }
  {
    // free bulk edges let one defect take every vertex of a closed window
    const Weights free_bulk = {0, 0, 15, 15, 0, 0, 15, 0};
    WindowIn in = window_of({vertex(3, 6, 3)}, 6, true);
    in.weights = free_bulk;
    WindowOut out = decode_window(in);
    expect(!out.peel_overflow && !out.store_overflow && incidence_check(in, out.correction).empty(),
           "a cluster of 504 vertices fits a peel stack");
    in = window_of({vertex(3, 6, 3)}, 7, true);
    in.weights = free_bulk;
    out = decode_window(in);
    expect(out.peel_overflow && !out.store_overflow, "a cluster of 588 vertices overflows a peel stack",
           std::to_string(out.store_demand));
  }
  {
    // a large cluster overflows a peel stack
    std::vector<int> pair_rows;
    for (int t = 0; t < 26; ++t)
      for (int c = 0; c < kChecks; c += 7) pair_rows.push_back(kChecks * t + c);
    WindowOut out = decode_window(window_of(pair_rows));
    expect(out.peel_overflow || out.store_overflow, "dense defects fail the window");
  }
}

// store bound

std::string bound_text(const WindowOut& out) {
  return std::to_string(out.store_bound) + " at step " + std::to_string(out.bound_step) + ", E " +
         std::to_string(out.bound_edges) + " V " + std::to_string(out.bound_vertices) + " R " +
         std::to_string(out.bound_kept);
}

bool bound_is(const WindowOut& out, int bound, int step, int edges, int vertices, int kept) {
  return out.store_bound == bound && out.bound_step == step && out.bound_edges == edges &&
         out.bound_vertices == vertices && out.bound_kept == kept;
}

void test_store_bound() {
  {
    WindowOut out = decode_window(window_of({}));
    expect(bound_is(out, 0, 0, 0, 0, 0), "no growth step, no store bound", bound_text(out));
  }
  {
    // both checks of qubit (6, 6) have 8 edges and share one; every edge weighs 8 and grows in step 1
    WindowOut out = decode_window(window_of({vertex(3, 6, 3), vertex(3, 7, 2)}));
    expect(bound_is(out, 17, 1, 15, 2, 0) && out.store_demand == 15, "store bound of a bulk pair",
           bound_text(out));
  }
  {
    // One closed round with class 0 at 1, class 3 at 1 and the rest at 15, so that growth runs
    // along the class-0 diagonals, chain A from check (0, 0) and chain B from check (0, 1), where
    // A[k] is plaquette (k, k + 1) and B[k] is plaquette (k, k + 3). A[0] and A[2] merge in step 1
    // into an even cluster with A[1] and A[3] unexpanded. B[5] grows one vertex each way a
    // step, B[1] joins in step 4, and its expansion in step 5 finds the class-1 edge to A[2],
    // stored in step 1 and no candidate in step 4, so R = 1. B[9] reaches both column-12 edges in
    // step 5 and growth ends.
    //   step 1: E 10 (A[0] 2, A[2] 4, B[5] 4), V 3, 5 grown
    //   steps 2 to 4: 6 new edges each, 2 grown each, V 4 (A[1], A[3] and B's two ends)
    //   step 5: E 33 - 11 = 22, V 4, R 1
    WindowIn in = window_of({vertex(0, 0, 0), vertex(0, 2, 1), vertex(0, 5, 3)}, 1, true);
    in.weights = {1, 15, 15, 1, 15, 15, 15, 15};
    WindowOut out = decode_window(in);
    expect(bound_is(out, 27, 5, 22, 4, 1) && out.steps == 5, "store bound with a kept edge found again",
           bound_text(out));
    expect(out.store_demand == 24 && out.grown.size() == 14 && !out.failed(), "edge-store count beside the bound",
           std::to_string(out.store_demand));

    // Without A[0], chain A stays active and grows to column 12 in step 10. The class-1 edges
    // that A[4] to A[7] find in steps 3 to 6 were stored in the same step or were candidates in
    // the step before, so they are not kept. B reaches the boundary in step 5, and the edges
    // that A[8] to A[10] find to B[7] to B[9] in steps 7 to 9 are kept.
    //   step 10: E 32 (54 stored, 22 grown), V 2 (A[11] and B[0]), R 3
    in = window_of({vertex(0, 2, 1), vertex(0, 5, 3)}, 1, true);
    in.weights = {1, 15, 15, 1, 15, 15, 15, 15};
    out = decode_window(in);
    expect(bound_is(out, 37, 10, 32, 2, 3) && out.steps == 10 && out.grown.size() == 24,
           "store bound counts only edges that no candidate kept", bound_text(out));
  }
  {
    // 513 defects fill rounds 0 to 5 and nine checks of round 6
    std::vector<int> many;
    for (int v = 0; v < 513; ++v) many.push_back(v);
    WindowOut out = decode_window(window_of(many));
    expect(out.defect_overflow && out.store_bound > kStoreDepth && out.bound_vertices >= 513,
           "a defect-store overflow exceeds the store bound", bound_text(out));
  }
}

// random windows

void test_random() {
  Sampler sampler(1);
  for (double p : {0.001, 0.003, 0.01}) {
    sampler.set_rates(uniform_rates(p));
    int windows = 0, bad = 0, overflow = 0, flips = 0;
    std::string first;
    for (int i = 0; i < 400; ++i) {
      bool final_window = i % 4 == 3;
      int rounds = final_window ? 1 + int(sampler.rng().below(26)) : 26;
      WindowIn in;
      in.events = sampler.window(rounds, !final_window);
      in.final_window = final_window;
      in.weights = flat(8);
      if (i % 5 == 4)
        for (auto& w : in.weights) w = uint8_t(sampler.rng().below(16));
      if (!final_window && i % 3 == 0)
        for (int c = 0; c < kChecks; ++c) in.carry_in[c] = sampler.rng().chance(p * 10);
      WindowOut out = decode_window(in);
      ++windows;
      if (out.store_bound < out.store_demand ||
          out.bound_edges + out.bound_vertices + out.bound_kept != out.store_bound ||
          out.store_bound < int(out.defects.size())) {
        ++bad;
        if (first.empty()) first = "store bound " + std::to_string(out.store_bound) + " below its count or parts";
      }
      if (out.failed()) {
        ++overflow;
        continue;
      }
      flips += int(out.flips.count());
      std::string why = incidence_check(in, out.correction);
      if (out.peel_fault) why = "peel left a seed odd";
      Flips again;
      bool observable;
      Checks carry;
      recompute(out.correction, in.final_window, rounds, &again, &observable, &carry);
      if (again != out.flips || observable != out.observable || carry != out.carry_out) why = "recompute differs";
      if (!why.empty()) {
        ++bad;
        if (first.empty()) first = why;
      }
    }
    char name[80];
    std::snprintf(name, sizeof name, "random windows at %.1f%% (%d windows, %d failed, %d flips)", p * 100, windows,
                  overflow, flips);
    expect(bad == 0, name, first);
  }

  // the sampler's run graph matches the window graph of a final window
  Sampler a(7, uniform_rates(0.01));
  RunStimulus run = a.run(20);
  std::vector<Checks> events = events_from_edges(20, false, run.errors);
  expect(events == run.events, "run events are the syndrome of the run errors");
  bool top_clean = true;
  for (int addr : run.errors)
    if (addr / kE == 19 && addr % kE >= 169) top_clean = false;
  expect(top_clean && run.beats.back().final_flag && !run.beats.front().final_flag, "no edge leaves the final round");
  Checks meas;
  bool beats_ok = true;
  for (int r = 0; r < 20; ++r) {
    meas ^= run.events[r];
    if (run.beats[r].meas != meas || run.beats[r].index != uint32_t(r)) beats_ok = false;
  }
  expect(beats_ok, "beats carry the running xor of the events");
  Sampler b(7, uniform_rates(0.01));
  expect(b.run(20).errors == run.errors, "sampler is repeatable");
}

// stream model

// reference windows of one run, computed without the stream model
std::vector<Record> reference(const std::vector<Checks>& events, int final_round, int broken_after,
                              uint32_t base = 0, const Weights& table = flat(8), int generation = 0) {
  std::vector<Record> records;
  Checks carry;
  auto normal = [&](int n) {
    WindowIn in;
    in.events.assign(events.begin() + 13 * n, events.begin() + 13 * n + 26);
    in.carry_in = carry;
    in.weights = table;
    WindowOut out = decode_window(in);
    Record record;
    record.flips = out.flips;
    record.observable = out.observable;
    record.first_round = base + uint32_t(13 * n);
    record.rounds = 13;
    record.generation = generation;
    carry = out.carry_out;
    records.push_back(record);
  };
  if (final_round >= 0) {
    int last = 0;
    for (int n = 0; 13 * n <= final_round; ++n)
      if (n == 0 || 13 * n + 13 <= final_round) last = n;
    for (int n = 0; n < last; ++n) normal(n);
    WindowIn in;
    in.events.assign(events.begin() + 13 * last, events.begin() + final_round + 1);
    in.carry_in = carry;
    in.final_window = true;
    in.weights = table;
    WindowOut out = decode_window(in);
    Record record;
    record.flips = out.flips;
    record.observable = out.observable;
    record.first_round = base + uint32_t(13 * last);
    record.rounds = final_round - 13 * last + 1;
    record.final_window = true;
    record.last = true;
    record.generation = generation;
    records.push_back(record);
  } else {
    int ready = 0;
    while (13 * ready + 25 <= broken_after) normal(ready++);
    Record closing;
    closing.failed = true;
    closing.cause = kSequence;
    closing.last = true;
    closing.first_round = base + uint32_t(13 * ready);
    closing.rounds = broken_after - 13 * ready + 1;
    closing.generation = generation;
    records.push_back(closing);
  }
  return records;
}

std::string feed(StreamModel& model, const std::vector<Record>& records) {
  for (const auto& r : records) {
    std::string why = model.check_record(r, r.last);
    if (!why.empty()) return why;
  }
  return model.pending_records() == 0 ? "" : std::to_string(model.pending_records()) + " records left";
}

std::vector<Checks> noisy(Sampler& sampler, int rounds) { return sampler.run(rounds).events; }

void test_stream() {
  Sampler sampler(11, uniform_rates(0.005));

  for (int f : {0, 12, 13, 25, 26, 38, 39, 51, 64}) {
    StreamModel model;
    std::vector<Checks> events = noisy(sampler, f + 1);
    for (const auto& beat : beats_from_events(events, true)) model.on_beat(beat);
    std::vector<Record> want = reference(events, f, -1);
    std::string why = feed(model, want);
    expect(why.empty(), "final flag on round " + std::to_string(f), why);
    expect(!model.run_open() && !model.resyncing(), "run ends after the final window, f = " + std::to_string(f));
  }

  {
    // records are checked field by field
    StreamModel model;
    std::vector<Checks> events = events_from_defects(26, {vertex(3, 6, 3), vertex(3, 7, 2)});
    for (const auto& beat : beats_from_events(events, true)) model.on_beat(beat);
    Record record = reference(events, 25, -1)[0];
    Record wrong = record;
    wrong.flips.flip(5);
    expect(!model.check_record(wrong, true).empty(), "wrong flips are rejected");
    model.reset();
    for (const auto& beat : beats_from_events(events, true)) model.on_beat(beat);
    wrong = record;
    wrong.rounds = 13;
    expect(!model.check_record(wrong, true).empty(), "wrong round count is rejected");
    model.reset();
    for (const auto& beat : beats_from_events(events, true)) model.on_beat(beat);
    expect(!model.check_record(record, false).empty(), "tlast must equal the last bit");
    model.reset();
    for (const auto& beat : beats_from_events(events, true)) model.on_beat(beat);
    wrong = record;
    wrong.reserved = 1;
    expect(!model.check_record(wrong, true).empty(), "reserved bits must be zero");
    expect(!model.check_record(record, true).empty(), "a record with none expected is rejected");
  }

  {
    // failures the design may add, and those it may not
    std::vector<Checks> events = events_from_defects(39, {vertex(3, 6, 3), vertex(3, 7, 2), vertex(20, 6, 3)});
    std::vector<Record> want = reference(events, 38, -1);
    for (int cause : {kBudget, kEdge, kDefect, kPeel}) {
      StreamModel model;
      for (const auto& beat : beats_from_events(events, true)) model.on_beat(beat);
      Record record = want[0];
      record.flips.reset();
      record.observable = false;
      record.failed = true;
      record.cause = cause;
      std::string why = model.check_record(record, false);
      bool allowed = cause == kBudget || cause == kEdge;
      expect(why.empty() == allowed, std::string("unexpected failure with cause ") + std::to_string(cause), why);
    }
    StreamModel model;
    for (const auto& beat : beats_from_events(events, true)) model.on_beat(beat);
    Record failed_rec = want[0];
    failed_rec.flips.reset();
    failed_rec.observable = false;
    failed_rec.failed = true;
    failed_rec.cause = kBudget;
    expect(model.check_record(failed_rec, false).empty(), "budget failure accepted");
    expect(model.summary().find("budget 1") != std::string::npos, "summary counts the budget failure",
           model.summary());
  }

  {
    // a failed window hands on no carry
    std::vector<Checks> events = events_from_defects(39, {vertex(12, 6, 3), vertex(13, 6, 3)});
    StreamModel model;
    for (const auto& beat : beats_from_events(events, true)) model.on_beat(beat);
    std::vector<Record> want = reference(events, 38, -1);
    Record first = want[0];
    first.failed = true;
    first.cause = kEdge;
    std::string why = model.check_record(first, false);
    WindowIn in;
    in.events.assign(events.begin() + 13, events.end());
    in.final_window = true;
    in.weights = flat(8);
    WindowOut out = decode_window(in);
    Record second = want[1];
    second.flips = out.flips;
    second.observable = out.observable;
    if (why.empty()) why = model.check_record(second, true);
    expect(why.empty() && out.defects.size() == 1, "failed window drops its carry", why);
  }

  {
    // the model predicts a defect store overflow
    std::vector<int> many;
    for (int v = 0; v < 600; ++v) many.push_back(v);
    std::vector<Checks> events = events_from_defects(26, many);
    StreamModel model;
    for (const auto& beat : beats_from_events(events, true)) model.on_beat(beat);
    Record record = reference(events, 25, -1)[0];
    expect(!model.check_record(record, true).empty(), "predicted overflow must fail");
    for (int cause : {kDefect, kEdge, kBudget, kPeel}) {
      model.reset();
      for (const auto& beat : beats_from_events(events, true)) model.on_beat(beat);
      Record bad = record;
      bad.flips.reset();
      bad.observable = false;
      bad.failed = true;
      bad.cause = cause;
      bool allowed = cause != kPeel;
      expect(model.check_record(bad, true).empty() == allowed, "defect overflow with cause " + std::to_string(cause));
    }
  }

  {
    // the model predicts a peel stack overflow under a written table
    const Weights free_bulk = {0, 0, 15, 15, 0, 0, 15, 0};
    std::vector<Checks> events = events_from_defects(7, {vertex(3, 6, 3)});
    for (int cause : {kNone, kPeel, kEdge, kBudget, kDefect}) {
      StreamModel model;
      model.on_weights_written(free_bulk);
      for (const auto& beat : beats_from_events(events, true)) model.on_beat(beat);
      Record record = reference(events, 6, -1, 0, free_bulk, 1)[0];
      record.failed = cause != kNone;
      record.cause = cause;
      if (record.failed) {
        record.flips.reset();
        record.observable = false;
      }
      bool allowed = cause == kPeel || cause == kEdge || cause == kBudget;
      expect(model.check_record(record, true).empty() == allowed, "peel overflow with cause " + std::to_string(cause));
    }
  }

  {
    // sequence error with a carry pending: window 0 is ready, window 1 is not
    std::vector<Checks> events = events_from_defects(30, {vertex(12, 6, 3), vertex(13, 6, 3)});
    StreamModel model;
    auto beats = beats_from_events(events, false);
    for (const auto& beat : beats) model.on_beat(beat);
    Beat stray = beats.back();
    stray.index = 77;
    model.on_beat(stray);
    std::vector<Record> want = reference(events, -1, 29);
    expect(want.size() == 2 && want[1].first_round == 13 && want[1].rounds == 17, "closing record fields");
    std::string why = feed(model, want);
    expect(why.empty(), "sequence error with a carry pending", why);
    expect(model.resyncing() && model.sequence_errors() == 1 && model.dropped_beats() == 1,
           "a breaking beat is dropped and ingest resyncs");

    // the next run starts with a zero carry
    std::vector<Checks> next = events_from_defects(26, {vertex(0, 6, 3), vertex(1, 6, 3)});
    for (const auto& beat : beats_from_events(next, true)) model.on_beat(beat);
    why = feed(model, reference(next, 25, -1));
    expect(why.empty(), "a new run starts without carry", why);
  }

  {
    // sequence error with no ready window
    StreamModel model;
    std::vector<Checks> events = noisy(sampler, 10);
    for (const auto& beat : beats_from_events(events, false)) model.on_beat(beat);
    Beat stray;
    stray.index = 3;
    model.on_beat(stray);
    std::vector<Record> want = reference(events, -1, 9);
    expect(want.size() == 1 && want[0].first_round == 0 && want[0].rounds == 10, "closing record from round 0");
    std::string why = feed(model, want);
    expect(why.empty(), "closing record of a run with no ready window", why);
  }

  {
    // index 0 mid-run closes the run and starts another with that beat
    StreamModel model;
    std::vector<Checks> first = noisy(sampler, 40);
    std::vector<Checks> second = noisy(sampler, 27);
    for (const auto& beat : beats_from_events(first, false)) model.on_beat(beat);
    for (const auto& beat : beats_from_events(second, true)) model.on_beat(beat);
    std::vector<Record> want = reference(first, -1, 39);
    for (const auto& r : reference(second, 26, -1)) want.push_back(r);
    std::string why = feed(model, want);
    expect(why.empty() && want.size() == 5, "index 0 mid-run", why);
    expect(model.sequence_errors() == 1 && model.dropped_beats() == 0, "index 0 is counted, not dropped");
  }

  {
    // the index wraps and the run goes on
    StreamModel model;
    uint64_t position = 13 * ((uint64_t(1) << 32) / 13 - 1);
    model.begin_run_at(position);
    int rounds = 60;
    std::vector<Checks> tail = noisy(sampler, rounds);
    std::vector<Checks> events(13, Checks());
    events.insert(events.end(), tail.begin(), tail.end());
    auto beats = beats_from_events(tail, true, uint32_t(position));
    bool wrapped = false;
    for (size_t i = 1; i < beats.size(); ++i) wrapped |= beats[i].index == 0;
    for (const auto& beat : beats) model.on_beat(beat);
    // reference windows counted from the first zero round
    std::vector<Record> want = reference(events, 13 + rounds - 1, -1, uint32_t(position - 13));
    std::string why = feed(model, want);
    expect(wrapped && why.empty() && model.sequence_errors() == 0, "index wrap at 0xFFFFFFFF", why);
    bool spans = false;
    for (const auto& r : want) spans |= r.first_round > 0xFFFFFF00u && r.first_round + 26 < 26;
    expect(spans, "a window spans the wrap");
  }

  {
    // resync after reset and after a breaking beat
    StreamModel model;
    Beat beat;
    beat.index = 5;
    model.on_beat(beat);
    beat.index = 6;
    model.on_beat(beat);
    expect(model.resyncing() && model.pending_records() == 0 && model.dropped_beats() == 2 &&
               model.sequence_errors() == 0,
           "resync drops beats after reset");
    beat.index = 7;
    beat.final_flag = true;
    model.on_beat(beat);
    expect(!model.resyncing() && !model.run_open(), "a final-flag beat ends the resync");
    beat.index = 8;
    beat.final_flag = false;
    model.on_beat(beat);
    expect(model.resyncing() && model.sequence_errors() == 1, "a beat other than index 0 between runs");
    std::vector<Checks> events = noisy(sampler, 14);
    for (const auto& b : beats_from_events(events, true)) model.on_beat(b);
    std::string why = feed(model, reference(events, 13, -1));
    expect(why.empty(), "index 0 ends the resync", why);

    // reset drops what was expected
    for (const auto& b : beats_from_events(events, true)) model.on_beat(b);
    model.reset();
    expect(model.pending_records() == 0 && model.resyncing(), "reset clears expectations");
  }

  {
    // weight tables and generations
    StreamModel model;
    std::vector<Checks> events = events_from_defects(52, {vertex(6, 2, 0), vertex(6, 4, 0), vertex(19, 2, 0),
                                                          vertex(19, 4, 0), vertex(32, 2, 0), vertex(32, 4, 0)});
    Weights light = flat(8);
    light[2] = 3;
    Weights other = flat(8);
    other[4] = 2;
    std::vector<Beat> beats = beats_from_events(events, true);
    auto play = [&](StreamModel& m, const std::vector<std::pair<int, Weights>>& writes) {
      for (size_t r = 0; r < beats.size(); ++r) {
        for (const auto& w : writes)
          if (w.first == int(r)) m.on_weights_written(w.second);
        m.on_beat(beats[r]);
      }
    };
    std::vector<Record> old_table = reference(events, 51, -1, 0, flat(8), 0);
    std::vector<Record> light_table = reference(events, 51, -1, 0, light, 1);
    expect(old_table[0].flips != light_table[0].flips, "the tables decode differently");
    play(model, {{5, light}, {30, other}});
    std::string why = model.check_record(old_table[0], false);
    if (why.empty()) why = model.check_record(light_table[1], false);
    expect(why.empty(), "a new generation takes a table written since the last change", why);
    Record third = reference(events, 51, -1, 0, light, 2)[2];
    expect(!model.check_record(third, third.last).empty(), "a table written before the one in force is refused");

    model.reset();
    play(model, {{5, light}});
    why = model.check_record(old_table[0], false);
    expect(why.empty() && !model.check_record(old_table[1], false).empty(),
           "a table written before a window's first round must be in force");

    model.reset();
    model.on_weights_written(light);
    for (const auto& b : beats_from_events(events, true)) model.on_beat(b);
    Record skipped = light_table[0];
    skipped.generation = 2;
    expect(!model.check_record(skipped, false).empty(), "the generation steps by one");
    model.reset();
    for (const auto& b : beats_from_events(events, true)) model.on_beat(b);
    expect(!model.check_record(light_table[0], false).empty(), "no new generation without a write");
    model.reset();
    model.on_weights_written(light);
    model.on_weights_written(other);
    for (const auto& b : beats_from_events(events, true)) model.on_beat(b);
    std::vector<Record> at_once = reference(events, 51, -1, 0, other, 1);
    why = model.check_record(at_once[0], false);
    if (why.empty()) why = model.check_record(at_once[1], false);
    expect(why.empty(), "the latest write may take effect at once", why);

    // a new generation never decodes with a table in force before it
    model.reset();
    play(model, {{5, light}});
    Record stale = old_table[0];
    stale.generation = 1;
    why = model.check_record(stale, false);
    expect(why.find("generation 1 is new") != std::string::npos &&
               why.find("stale weight table 0 (0x88888888)") != std::string::npos,
           "a new generation decoded with the reset table is refused", why);
    model.reset();
    play(model, {{5, light}, {30, other}});
    why = model.check_record(light_table[0], false);
    if (why.empty()) why = model.check_record(light_table[1], false);
    expect(why.empty(), "a new generation decoded with the new table is accepted", why);
    why = model.check_record(third, third.last);
    expect(why.find("generation 2 is new") != std::string::npos &&
               why.find("stale weight table 1 (0x88888388)") != std::string::npos,
           "a new generation decoded with the table in force is refused", why);

    // two writes before an opening, the second one takes effect
    WindowIn head;
    head.events.assign(events.begin(), events.begin() + 26);
    head.weights = flat(8);
    Checks carry = decode_window(head).carry_out;
    auto second = [&](const Weights& table) {
      WindowIn in;
      in.events.assign(events.begin() + 13, events.begin() + 39);
      in.carry_in = carry;
      in.weights = table;
      WindowOut out = decode_window(in);
      Record record;
      record.flips = out.flips;
      record.observable = out.observable;
      record.first_round = 13;
      record.rounds = 13;
      record.generation = 1;
      return record;
    };
    expect(second(light).flips != second(other).flips, "the two writes decode differently");
    model.reset();
    play(model, {{16, light}, {18, other}});
    why = model.check_record(old_table[0], false);
    if (why.empty()) why = model.check_record(second(light), false);
    expect(why.find("stale weight table 1") != std::string::npos,
           "the first of two writes before the window can open is refused", why);
    model.reset();
    play(model, {{16, light}, {18, other}});
    why = model.check_record(old_table[0], false);
    if (why.empty()) why = model.check_record(second(other), false);
    expect(why.empty(), "the second of two writes before the window can open takes effect", why);
  }
}

}  // namespace

int main() {
  test_lattice();
  test_packing();
  test_windows();
  test_store_bound();
  test_random();
  test_stream();
  std::printf("model: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

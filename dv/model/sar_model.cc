#include "sar_model.h"

#include <algorithm>
#include <cstdio>
#include <memory>
#include <mutex>
#include <sstream>

namespace sar {

namespace {

constexpr int kSpacelike = 169;
constexpr int kTimelikeBase = 169;
constexpr int kDiagonalBase = 253;
constexpr int kCommitRounds = 13;
constexpr int kCommitLastRound = 12;
constexpr int kPeelLimit = kStackDepth;

// bit fields

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    if ((words[bit / 32] >> (bit % 32)) & 1u) value |= uint64_t(1) << i;
  }
  return value;
}

void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    if ((value >> i) & 1u) words[bit / 32] |= 1u << (bit % 32);
  }
}

// plaquettes, qubits and hooks

int plaquette_col(int row, int slot) { return 2 * slot + 1 + (row & 1); }

int check_at(int row, int col) {
  if (row < 0 || row > 13 || col < 0 || col > 12) return -1;
  if (((row + col) & 1) == 0) return -1;
  int slot = (col - 1 - (row & 1)) / 2;
  if (slot < 0 || slot > 5) return -1;
  return 6 * row + slot;
}

bool qubit_exists(int r, int c) { return r >= 0 && r <= 12 && c >= 0 && c <= 12; }

void qubit_checks(int q, int* first, int* second) {
  int r = q / 13;
  int c = q % 13;
  if ((r + c) & 1) {
    *first = c >= 1 ? check_at(r, c) : -1;
    *second = c <= 11 ? check_at(r + 1, c + 1) : -1;
  } else {
    *first = c <= 11 ? check_at(r, c + 1) : -1;
    *second = c >= 1 ? check_at(r + 1, c) : -1;
  }
}

int hook_partner(int check) {
  int row = check / 6;
  int slot = check % 6;
  if (row == 13) return 6 * 12 + slot;
  if (row & 1) return 6 * (row + 1) + slot;
  return slot >= 1 ? 6 * (row + 1) + slot - 1 : -1;
}

int hook_qubit(int check) {
  int row = check / 6;
  int col = plaquette_col(row, check % 6);
  return 13 * std::min(row, 12) + col - 1;
}

// cached lattice of one window shape

struct Lattice {
  int rounds = 0;
  bool top_open = false;
  std::vector<Edge> edges;                 // addr -1 where the edge does not exist
  std::vector<std::vector<int>> incident;  // per check vertex
};

const Lattice& lattice(int rounds, bool top_open) {
  static std::mutex guard;
  static std::unique_ptr<Lattice> cache[2][kWindowRounds + 1];
  std::lock_guard<std::mutex> lock(guard);
  auto& slot = cache[top_open ? 1 : 0][rounds];
  if (!slot) {
    auto built = std::make_unique<Lattice>();
    built->rounds = rounds;
    built->top_open = top_open;
    built->edges.resize(kEdgesPerRound * rounds);
    for (int addr = 0; addr < kEdgesPerRound * rounds; ++addr) {
      Edge edge;
      if (!edge_of(addr, rounds, top_open, &edge)) edge.addr = -1;
      built->edges[addr] = edge;
    }
    built->incident.resize(kChecks * rounds);
    for (int v = 0; v < kChecks * rounds; ++v) built->incident[v] = incident_edges(v, rounds, top_open);
    slot = std::move(built);
  }
  return *slot;
}

bool valid_shape(int rounds, bool top_open) {
  return rounds >= 1 && rounds <= kWindowRounds && (!top_open || rounds == kWindowRounds);
}

std::string vertex_name(int v) {
  if (v == kBoundary) return "boundary";
  std::ostringstream out;
  out << "vertex " << v << " (round " << v / kChecks << ", row " << (v % kChecks) / 6 << ", slot "
      << v % 6 << ")";
  return out.str();
}

std::string mask_list(const Flips& flips) {
  std::ostringstream out;
  out << "{";
  bool first = true;
  for (int q = 0; q < kQubits; ++q) {
    if (!flips[q]) continue;
    out << (first ? "" : " ") << q;
    first = false;
  }
  out << "}";
  return out.str();
}

const char* cause_name(int cause) {
  switch (cause) {
    case kNone: return "none";
    case kBudget: return "budget";
    case kDefect: return "defect store";
    case kEdge: return "edge store";
    case kPeel: return "peel stack";
    case kSequence: return "sequence";
    default: return "unused";
  }
}

}  // namespace

// beats and records

std::array<uint32_t, 4> Beat::pack() const {
  std::array<uint32_t, 4> words{};
  for (int c = 0; c < kChecks; ++c)
    if (meas[c]) words[c / 32] |= 1u << (c % 32);
  put_bits(words.data(), 84, 1, final_flag);
  words[3] = index;
  return words;
}

Beat Beat::unpack(const uint32_t words[4]) {
  Beat beat;
  for (int c = 0; c < kChecks; ++c) beat.meas[c] = (words[c / 32] >> (c % 32)) & 1u;
  beat.final_flag = get_bits(words, 84, 1);
  beat.index = words[3];
  return beat;
}

std::array<uint32_t, 8> Record::pack() const {
  std::array<uint32_t, 8> words{};
  for (int q = 0; q < kQubits; ++q)
    if (flips[q]) words[q / 32] |= 1u << (q % 32);
  put_bits(words.data(), 169, 1, observable);
  put_bits(words.data(), 170, 1, failed);
  put_bits(words.data(), 171, 3, uint64_t(cause) & 7);
  put_bits(words.data(), 174, 1, final_window);
  put_bits(words.data(), 175, 1, last);
  put_bits(words.data(), 176, 4, uint64_t(generation) & 15);
  put_bits(words.data(), 180, 32, first_round);
  put_bits(words.data(), 212, 5, uint64_t(rounds) & 31);
  put_bits(words.data(), 217, 39, reserved);
  return words;
}

Record Record::unpack(const uint32_t words[8]) {
  Record record;
  for (int q = 0; q < kQubits; ++q) record.flips[q] = (words[q / 32] >> (q % 32)) & 1u;
  record.observable = get_bits(words, 169, 1);
  record.failed = get_bits(words, 170, 1);
  record.cause = int(get_bits(words, 171, 3));
  record.final_window = get_bits(words, 174, 1);
  record.last = get_bits(words, 175, 1);
  record.generation = int(get_bits(words, 176, 4));
  record.first_round = uint32_t(get_bits(words, 180, 32));
  record.rounds = int(get_bits(words, 212, 5));
  record.reserved = get_bits(words, 217, 39);
  return record;
}

std::string Record::str() const {
  char head[160];
  std::snprintf(head, sizeof head, "first 0x%08x rounds %d final %d last %d gen %d failed %d cause %s obs %d",
                first_round, rounds, int(final_window), int(last), generation, int(failed),
                cause_name(cause), int(observable));
  std::string text = head;
  text += " flips " + mask_list(flips);
  if (reserved) text += " reserved nonzero";
  return text;
}

// lattice

bool edge_of(int addr, int rounds, bool top_open, Edge* out) {
  if (addr < 0 || rounds < 1 || addr >= kEdgesPerRound * rounds) return false;
  Edge edge;
  edge.addr = addr;
  edge.round = addr / kEdgesPerRound;
  edge.k = addr % kEdgesPerRound;
  int t = edge.round;
  int k = edge.k;
  bool last = t == rounds - 1;

  if (k < kSpacelike) {
    int first, second;
    qubit_checks(k, &first, &second);
    int c = k % 13;
    int r = k / 13;
    edge.qubit = k;
    if (first >= 0 && second >= 0) {
      edge.a = kChecks * t + first;
      edge.b = kChecks * t + second;
      edge.cls = ((r + c) & 1) ? 0 : 1;
    } else {
      edge.a = kChecks * t + (first >= 0 ? first : second);
      edge.b = kBoundary;
      edge.cls = c == 0 ? 2 : 3;
    }
  } else if (k < kDiagonalBase) {
    if (last && !top_open) return false;
    int c = k - kTimelikeBase;
    edge.a = kChecks * t + c;
    edge.b = last ? kBoundary : kChecks * (t + 1) + c;
    edge.cls = 4;
  } else {
    if (last && !top_open) return false;
    int c = k - kDiagonalBase;
    int partner = hook_partner(c);
    edge.qubit = hook_qubit(c);
    edge.a = kChecks * t + c;
    if (partner < 0) {
      edge.b = kBoundary;
      edge.cls = 6;
    } else {
      edge.b = last ? kBoundary : kChecks * (t + 1) + partner;
      edge.cls = 5;
    }
  }
  if (out) *out = edge;
  return true;
}

std::vector<int> incident_edges(int vertex, int rounds, bool top_open) {
  std::vector<int> list;
  if (vertex < 0 || vertex >= kChecks * rounds) return list;
  int t = vertex / kChecks;
  int c = vertex % kChecks;
  int row = c / 6;
  int col = plaquette_col(row, c % 6);

  std::vector<int> wanted;
  if (t >= 1) {
    int below = kEdgesPerRound * (t - 1);
    wanted.push_back(below + kTimelikeBase + c);
    for (int other = 0; other < kChecks; ++other)
      if (hook_partner(other) == c) wanted.push_back(below + kDiagonalBase + other);
  }
  const int corners[4][2] = {{row - 1, col - 1}, {row - 1, col}, {row, col - 1}, {row, col}};
  for (const auto& corner : corners)
    if (qubit_exists(corner[0], corner[1])) wanted.push_back(kEdgesPerRound * t + 13 * corner[0] + corner[1]);
  wanted.push_back(kEdgesPerRound * t + kTimelikeBase + c);
  wanted.push_back(kEdgesPerRound * t + kDiagonalBase + c);

  for (int addr : wanted) {
    Edge edge;
    if (!edge_of(addr, rounds, top_open, &edge)) continue;
    if (edge.a == vertex || edge.b == vertex) list.push_back(addr);
  }
  return list;
}

// window decode

namespace {

class Growth {
 public:
  Growth(const Lattice& lat, const Weights& weights, const std::vector<int>& defects)
      : lat_(lat), weights_(weights), vertices_(kChecks * lat.rounds) {
    parent_.resize(vertices_);
    for (int v = 0; v < vertices_; ++v) parent_[v] = v;
    size_.assign(vertices_, 1);
    parity_.assign(vertices_, 0);
    boundary_.assign(vertices_, 0);
    clustered_.assign(vertices_, 0);
    expanded_.assign(vertices_, 0);
    size_t edges = lat.edges.size();
    stored_.assign(edges, 0);
    grown_.assign(edges, 0);
    remaining_.assign(edges, 0);
    stored_step_.assign(edges, 0);
    candidate_step_.assign(edges, 0);
    for (int v : defects) {
      parity_[v] = 1;
      mark_clustered(v);
    }
  }

  int find(int v) {
    while (parent_[v] != v) {
      parent_[v] = parent_[parent_[v]];
      v = parent_[v];
    }
    return v;
  }

  bool active_root(int root) const { return parity_[root] && !boundary_[root]; }

  void run(WindowOut* out) {
    int kept_found = 0;
    for (int step = 1;; ++step) {
      // active clusters
      bool any = false;
      for (int v : clustered_list_)
        if (active_root(find(v))) {
          any = true;
          break;
        }
      if (!any) break;

      // expansion
      int unexpanded = 0;
      std::vector<int> to_expand;
      for (int v : clustered_list_) {
        if (expanded_[v]) continue;
        ++unexpanded;
        if (active_root(find(v))) to_expand.push_back(v);
      }
      for (int v : to_expand) {
        expanded_[v] = 1;
        for (int addr : lat_.incident[v]) {
          if (stored_[addr]) {
            // a kept edge found again takes a second entry
            if (!grown_[addr] && stored_step_[addr] < step && candidate_step_[addr] != step - 1) ++kept_found;
            continue;
          }
          stored_[addr] = 1;
          stored_step_[addr] = step;
          remaining_[addr] = weights_[lat_.edges[addr].cls] & 15;
          open_.push_back(addr);
        }
      }

      // store bound
      int bound = int(open_.size()) + unexpanded + kept_found;
      if (bound > out->store_bound) {
        out->store_bound = bound;
        out->bound_step = step;
        out->bound_edges = int(open_.size());
        out->bound_vertices = unexpanded;
        out->bound_kept = kept_found;
      }

      // edge-store demand
      int demand = 0;
      for (int v : clustered_list_)
        if (!expanded_[v]) ++demand;
      for (int addr : open_) {
        const Edge& edge = lat_.edges[addr];
        if (edge.b == kBoundary || find(edge.a) != find(edge.b)) ++demand;
      }
      out->store_demand = std::max(out->store_demand, demand);

      // candidates
      std::vector<int> candidates;
      for (int addr : open_) {
        const Edge& edge = lat_.edges[addr];
        int ra = find(edge.a);
        if (edge.b == kBoundary) {
          if (active_root(ra)) candidates.push_back(addr);
        } else {
          int rb = find(edge.b);
          if (ra != rb && (active_root(ra) || active_root(rb))) candidates.push_back(addr);
        }
      }
      for (int addr : candidates) candidate_step_[addr] = step;
      if (candidates.empty()) break;
      ++out->steps;

      int least = 16;
      for (int addr : candidates) least = std::min(least, remaining_[addr]);
      std::vector<int> grow;
      for (int addr : candidates) {
        remaining_[addr] -= least;
        if (remaining_[addr] == 0) grow.push_back(addr);
      }
      std::sort(grow.begin(), grow.end());

      // growth and unions in ascending edge address
      for (int addr : grow) {
        const Edge& edge = lat_.edges[addr];
        grown_[addr] = 1;
        if (edge.b == kBoundary) {
          boundary_[find(edge.a)] = 1;
        } else {
          mark_clustered(edge.a);
          mark_clustered(edge.b);
          unite(edge.a, edge.b);
        }
      }
      open_.erase(std::remove_if(open_.begin(), open_.end(), [&](int addr) { return grown_[addr] != 0; }),
                  open_.end());
    }
  }

  const std::vector<char>& grown() const { return grown_; }
  int cluster_size(int v) { return size_[find(v)]; }

 private:
  void mark_clustered(int v) {
    if (clustered_[v]) return;
    clustered_[v] = 1;
    clustered_list_.push_back(v);
  }

  // the larger cluster keeps its root, the lower vertex index on equal sizes
  void unite(int a, int b) {
    int ra = find(a);
    int rb = find(b);
    if (ra == rb) return;
    int root = ra, child = rb;
    if (size_[rb] > size_[ra] || (size_[rb] == size_[ra] && rb < ra)) std::swap(root, child);
    parent_[child] = root;
    size_[root] += size_[child];
    parity_[root] ^= parity_[child];
    boundary_[root] |= boundary_[child];
  }

  const Lattice& lat_;
  Weights weights_;
  int vertices_;
  std::vector<int> parent_, size_;
  std::vector<char> parity_, boundary_, clustered_, expanded_;
  std::vector<int> clustered_list_;
  std::vector<char> stored_, grown_;
  std::vector<int> remaining_;
  std::vector<int> stored_step_, candidate_step_;  // 0 before the first step
  std::vector<int> open_;  // stored and not grown
};

}  // namespace

WindowOut decode_window(const WindowIn& in) {
  WindowOut out;
  int rounds = int(in.events.size());
  bool top_open = !in.final_window;
  if (!valid_shape(rounds, top_open)) {
    out.peel_fault = true;
    return out;
  }
  const Lattice& lat = lattice(rounds, top_open);

  // defects
  for (int t = 0; t < rounds; ++t) {
    Checks row = in.events[t];
    if (t == 0) row ^= in.carry_in;
    for (int c = 0; c < kChecks; ++c)
      if (row[c]) out.defects.push_back(kChecks * t + c);
  }
  if (int(out.defects.size()) > kDefectDepth) {
    out.defect_overflow = true;

    // the store bound still counts every growth step
    WindowOut trial;
    Growth(lat, in.weights, out.defects).run(&trial);
    out.store_bound = trial.store_bound;
    out.bound_step = trial.bound_step;
    out.bound_edges = trial.bound_edges;
    out.bound_vertices = trial.bound_vertices;
    out.bound_kept = trial.bound_kept;
    return out;
  }

  Growth growth(lat, in.weights, out.defects);
  growth.run(&out);
  out.store_overflow = out.store_demand > kStoreDepth;
  const std::vector<char>& grown = growth.grown();
  for (size_t addr = 0; addr < grown.size(); ++addr)
    if (grown[addr]) out.grown.push_back(int(addr));

  // peeling, one search per cluster from its lowest-index defect
  int vertices = kChecks * rounds;
  std::vector<char> defect(vertices, 0), reached(vertices, 0), residual(vertices, 0);
  std::vector<int> tree_edge(vertices, -1), tree_parent(vertices, -1);
  std::vector<char> emitted(lat.edges.size(), 0);
  for (int v : out.defects) defect[v] = 1;

  for (int seed : out.defects) {
    if (reached[seed]) continue;
    if (growth.cluster_size(seed) > kPeelLimit) out.peel_overflow = true;

    std::vector<int> visit{seed};
    reached[seed] = 1;
    int link = -1, link_vertex = -1;
    for (size_t i = 0; i < visit.size(); ++i) {
      int v = visit[i];
      for (int addr : lat.incident[v]) {
        if (!grown[addr]) continue;
        const Edge& edge = lat.edges[addr];
        int w = edge.a == v ? edge.b : edge.a;
        if (w == kBoundary) {
          if (link < 0) {
            link = addr;
            link_vertex = v;
          }
        } else if (!reached[w]) {
          reached[w] = 1;
          tree_edge[w] = addr;
          tree_parent[w] = v;
          visit.push_back(w);
        }
      }
    }
    if (int(visit.size()) != growth.cluster_size(seed)) out.peel_fault = true;

    for (int v : visit) residual[v] = defect[v];
    for (size_t i = visit.size() - 1; i >= 1; --i) {
      int v = visit[i];
      if (!residual[v]) continue;
      emitted[tree_edge[v]] ^= 1;
      residual[tree_parent[v]] ^= 1;
    }
    if (residual[seed]) {
      if (link < 0) {
        out.peel_fault = true;
      } else {
        emitted[link] ^= 1;
        for (int v = link_vertex; v != seed; v = tree_parent[v]) emitted[tree_edge[v]] ^= 1;
      }
    }
  }
  for (size_t addr = 0; addr < emitted.size(); ++addr)
    if (emitted[addr]) out.correction.push_back(int(addr));

  recompute(out.correction, in.final_window, rounds, &out.flips, &out.observable, &out.carry_out);
  return out;
}

void recompute(const std::vector<int>& correction_edges, bool final_window, int rounds, Flips* flips,
               bool* observable, Checks* carry) {
  Flips mask;
  Checks carry_mask;
  bool top_open = !final_window;
  for (int addr : correction_edges) {
    Edge edge;
    if (!edge_of(addr, rounds, top_open, &edge)) continue;
    bool committed = final_window || edge.round <= kCommitLastRound;
    if (committed && edge.qubit >= 0) mask.flip(edge.qubit);
    bool crosses = !final_window && edge.round == kCommitLastRound && edge.k >= kTimelikeBase &&
                   edge.b != kBoundary;
    if (crosses) carry_mask.flip(edge.b % kChecks);
  }
  bool parity = false;
  for (int r = 0; r < 13; ++r) parity ^= mask[13 * r];
  if (flips) *flips = mask;
  if (observable) *observable = parity;
  if (carry) *carry = carry_mask;
}

std::string incidence_check(const WindowIn& in, const std::vector<int>& correction_edges) {
  int rounds = int(in.events.size());
  bool top_open = !in.final_window;
  if (!valid_shape(rounds, top_open)) return "window of " + std::to_string(rounds) + " rounds cannot be decoded";
  int vertices = kChecks * rounds;
  std::vector<char> syndrome(vertices, 0);
  for (int addr : correction_edges) {
    Edge edge;
    if (!edge_of(addr, rounds, top_open, &edge))
      return "correction edge " + std::to_string(addr) + " does not exist in the window";
    syndrome[edge.a] ^= 1;
    if (edge.b != kBoundary) syndrome[edge.b] ^= 1;
  }
  for (int v = 0; v < vertices; ++v) {
    bool want = in.events[v / kChecks][v % kChecks];
    if (v < kChecks) want ^= in.carry_in[v];
    if (bool(syndrome[v]) == want) continue;
    return vertex_name(v) + (want ? " is a defect left unmatched by the correction"
                                  : " is no defect but the correction ends on it");
  }
  return "";
}

// stream model

StreamModel::StreamModel() { reset(); }

void StreamModel::reset() {
  mode_ = kResync;
  position_ = 0;
  meas_.reset();
  history_.clear();
  history_settled_.clear();
  history_base_ = 0;
  beat_settled_ = 0;
  next_window_ = 0;
  pending_.clear();
  Weights reset_table;
  reset_table.fill(8);
  tables_.assign(1, reset_table);
  generation_ = 0;
  hypotheses_.assign(1, Hypothesis());
}

void StreamModel::on_weights_written(const Weights& w) {
  Weights table;
  for (int c = 0; c < kClasses; ++c) table[c] = w[c] & 15;
  tables_.push_back(table);
}

void StreamModel::start_run() {
  mode_ = kRun;
  position_ = 0;
  meas_.reset();
  history_.clear();
  history_settled_.clear();
  history_base_ = 0;
  next_window_ = 0;
}

void StreamModel::begin_run_at(uint64_t position) {
  start_run();
  position_ = position;
  history_.assign(kHalfRounds, Checks());
  history_settled_.assign(kHalfRounds, 0);
  history_base_ = position - kHalfRounds;
  next_window_ = position / kHalfRounds - 1;
  for (auto& h : hypotheses_) h.carry.reset();
}

void StreamModel::take_round(const Beat& beat, int settled) {
  history_.push_back(beat.meas ^ meas_);
  history_settled_.push_back(settled);
  meas_ = beat.meas;
  uint64_t r = position_++;

  uint64_t window;
  int rounds;
  if (beat.final_flag) {
    window = r < 2 * kHalfRounds ? 0 : (r - kHalfRounds) / kHalfRounds;
    rounds = int(r - kHalfRounds * window + 1);
  } else if (r >= kWindowRounds - 1 && (r - (kWindowRounds - 1)) % kHalfRounds == 0) {
    window = (r - (kWindowRounds - 1)) / kHalfRounds;
    rounds = kWindowRounds;
  } else {
    return;
  }

  Pending p;
  p.first_of_run = window == 0;
  p.final_window = beat.final_flag;
  p.first_round = uint32_t(kHalfRounds * window);
  p.rounds = rounds;
  uint64_t offset = kHalfRounds * window - history_base_;
  p.events.assign(history_.begin() + offset, history_.begin() + offset + rounds);
  // a later window opens only once the one before has ended, which is after that one's last round
  p.settled = history_settled_[offset + (window == 0 ? 0 : kHalfRounds - 1)];
  pending_.push_back(p);
  next_window_ = window + 1;

  if (beat.final_flag) {
    mode_ = kIdle;
    history_.clear();
    history_settled_.clear();
    return;
  }
  while (history_base_ < kHalfRounds * next_window_) {
    history_.pop_front();
    history_settled_.pop_front();
    ++history_base_;
  }
}

// the closing record covers the rounds that no ready window commits
void StreamModel::close_run() {
  uint64_t last = position_ - 1;
  uint64_t first = kHalfRounds * next_window_;
  Pending p;
  p.closing = true;
  p.first_round = uint32_t(first);
  p.rounds = int(last - first + 1);
  uint64_t opened = first + (next_window_ == 0 ? 0 : kHalfRounds - 1);
  p.settled = opened < position_ ? history_settled_[opened - history_base_] : 0;
  pending_.push_back(p);
  history_.clear();
  history_settled_.clear();
}

// Two writes never share a cycle, so of the tables reported before this beat all but the last
// were written in an earlier cycle and are taken by any opening from this beat on.
void StreamModel::on_beat(const Beat& beat) {
  int settled = std::max(beat_settled_, int(tables_.size()) - 1);
  beat_settled_ = int(tables_.size());
  switch (mode_) {
    case kResync:
      if (beat.index == 0) {
        start_run();
        take_round(beat, settled);
      } else {
        ++dropped_;
        if (beat.final_flag) mode_ = kIdle;
      }
      break;
    case kIdle:
      if (beat.index == 0) {
        start_run();
        take_round(beat, settled);
      } else {
        ++sequence_errors_;
        ++dropped_;
        mode_ = kResync;
      }
      break;
    case kRun:
      if (beat.index == uint32_t(position_)) {
        take_round(beat, settled);
        break;
      }
      ++sequence_errors_;
      close_run();
      if (beat.index == 0) {
        start_run();
        take_round(beat, settled);
      } else {
        ++dropped_;
        mode_ = kResync;
      }
      break;
  }
}

int StreamModel::pending_records() const { return int(pending_.size()); }

std::string StreamModel::fail(const std::string& why) {
  ++mismatches_;
  return "record " + std::to_string(records_) + ": " + why;
}

namespace {

// judges one record against one decode; "" when it is accepted
std::string judge(const Record& dut, const WindowOut& out) {
  if (out.failed()) {
    bool allowed = dut.cause == kBudget || dut.cause == kEdge;
    if (dut.cause == kDefect) allowed = out.defect_overflow;
    if (dut.cause == kPeel) allowed = out.peel_overflow && !out.defect_overflow && !out.store_overflow;
    if (!dut.failed) {
      std::string why = out.defect_overflow ? "defect store overflow (" + std::to_string(out.defects.size()) + " defects)"
                        : out.store_overflow ? "edge store demand " + std::to_string(out.store_demand)
                                             : "peel stack overflow";
      return "the model expects a failed record for a " + why + ", seen a normal one";
    }
    if (!allowed) return std::string("cause ") + cause_name(dut.cause) + " is not allowed for this failure";
    return "";
  }
  if (dut.failed) {
    if (dut.cause == kBudget || dut.cause == kEdge) return "";
    return std::string("failed with cause ") + cause_name(dut.cause) + " where the model decodes normally";
  }
  if (out.peel_fault) return "the model's own peel left a seed odd";
  if (dut.flips != out.flips || dut.observable != out.observable) {
    Flips diff = dut.flips ^ out.flips;
    return "flips differ at qubits " + mask_list(diff) + ", expected " + mask_list(out.flips) + " obs " +
           std::to_string(out.observable) + ", seen " + mask_list(dut.flips) + " obs " +
           std::to_string(dut.observable);
  }
  return "";
}

// "weight table 3 (0x12345678)" or "weight tables 0 (0x88888888) and 3 (0x12345678)"
std::string table_names(const std::vector<int>& indices, const std::vector<Weights>& tables) {
  std::string text = indices.size() == 1 ? "weight table " : "weight tables ";
  for (size_t i = 0; i < indices.size(); ++i) {
    uint32_t value = 0;
    for (int c = 0; c < kClasses; ++c) value |= uint32_t(tables[indices[i]][c] & 15) << (4 * c);
    char item[32];
    std::snprintf(item, sizeof item, "%d (0x%08x)", indices[i], value);
    if (i > 0) text += i + 1 == indices.size() ? " and " : ", ";
    text += item;
  }
  return text;
}

}  // namespace

// The model cannot see when a window opens, so it cannot tell which pending table an opening
// copied. Every table that can be in force is kept as a hypothesis with its own carry, and a
// record is accepted when one of them explains it. A new generation takes a table written after
// the one its hypothesis holds, never that table or an earlier one, and an unchanged generation
// decodes with exactly the table held.
std::string StreamModel::check_record(const Record& dut, bool tlast) {
  if (pending_.empty()) return fail("no record is expected, seen " + dut.str());
  Pending p = pending_.front();
  pending_.pop_front();
  ++records_;

  Record expect;
  expect.first_round = p.first_round;
  expect.rounds = p.closing || p.final_window ? p.rounds : kCommitRounds;
  expect.final_window = p.final_window;
  expect.last = p.closing || p.final_window;
  if (p.closing) {
    expect.failed = true;
    expect.cause = kSequence;
  }

  // fields that no decode changes
  std::string fields;
  if (tlast != dut.last) fields += " tlast differs from the last bit;";
  if (dut.first_round != expect.first_round) fields += " first round;";
  if (dut.rounds != expect.rounds) fields += " rounds;";
  if (dut.final_window != expect.final_window) fields += " final;";
  if (dut.last != expect.last) fields += " last;";
  if (dut.reserved) fields += " reserved bits;";
  if (dut.cause > kSequence) fields += " cause out of range;";
  if (dut.failed != (dut.cause != kNone)) fields += " failed bit and cause disagree;";
  if (dut.failed && (dut.flips.any() || dut.observable)) fields += " failed record with flips;";
  if (p.closing && (!dut.failed || dut.cause != kSequence)) fields += " closing record not failed with cause sequence;";
  if (!p.closing && dut.cause == kSequence) fields += " cause sequence on a window;";
  bool same_generation = dut.generation == generation_;
  bool next_generation = dut.generation == ((generation_ + 1) & 15);
  if (!same_generation && !next_generation) fields += " generation;";
  if (!fields.empty()) {
    expect.generation = generation_;
    if (!p.closing) ++windows_;
    return fail("field mismatch:" + fields + " expected " + expect.str() + ", seen " + dut.str());
  }

  // tables that can be in force
  int oldest = std::max(0, p.settled - 1);
  auto add = [](std::vector<Hypothesis>& list, int table, const Checks& carry) {
    for (const auto& h : list)
      if (h.table == table && h.carry == carry) return;
    list.push_back(Hypothesis{table, carry});
  };
  auto allowed = [&](const Hypothesis& h, int table) {
    return same_generation ? table == h.table && table >= oldest : table > h.table && table >= oldest;
  };
  std::vector<Hypothesis> trials;
  for (const auto& h : hypotheses_)
    for (int j = 0; j < int(tables_.size()); ++j)
      if (allowed(h, j)) add(trials, j, h.carry);
  if (trials.empty()) {
    expect.generation = generation_;
    if (!p.closing) ++windows_;
    std::string why = same_generation ? "generation " + std::to_string(generation_) +
                                            " kept although weight table " + std::to_string(oldest) +
                                            " was written before the window could open"
                                      : "generation " + std::to_string(dut.generation) +
                                            " with no weight table written since generation " +
                                            std::to_string(generation_);
    return fail(why + "; expected " + expect.str() + ", seen " + dut.str());
  }

  // decodes shared between hypotheses
  struct Done {
    Weights table;
    Checks carry;
    WindowOut out;
  };
  std::deque<Done> done;
  auto decode = [&](int table, const Checks& carry) -> const WindowOut& {
    WindowIn in;
    in.events = p.events;
    in.carry_in = p.first_of_run ? Checks() : carry;
    in.final_window = p.final_window;
    in.weights = tables_[table];
    for (const auto& d : done)
      if (d.table == in.weights && d.carry == in.carry_in) return d.out;
    done.push_back(Done{in.weights, in.carry_in, decode_window(in)});
    return done.back().out;
  };
  auto carry_after = [&](const WindowOut& out) { return dut.failed || p.final_window ? Checks() : out.carry_out; };

  std::vector<Hypothesis> survivors;
  std::string first_reason;
  bool predicted = false;
  for (const auto& h : trials) {
    if (p.closing) {
      add(survivors, h.table, Checks());
      continue;
    }
    const WindowOut& out = decode(h.table, h.carry);
    std::string reason = judge(dut, out);
    if (!reason.empty()) {
      if (first_reason.empty()) first_reason = reason;
      continue;
    }
    predicted = predicted || out.failed();
    add(survivors, h.table, carry_after(out));
  }

  if (!p.closing) ++windows_;
  if (p.final_window) ++finals_;
  if (p.closing) ++closings_;
  if (survivors.empty()) {
    std::vector<int> candidates;
    for (const auto& h : trials)
      if (std::find(candidates.begin(), candidates.end(), h.table) == candidates.end()) candidates.push_back(h.table);
    std::sort(candidates.begin(), candidates.end());

    // tables that explain the record but are not allowed
    std::vector<int> stale;
    std::vector<Checks> resume;
    for (const auto& h : hypotheses_) {
      if (same_generation && h.table < oldest) continue;
      for (int t = 0; t < int(tables_.size()); ++t) {
        if (allowed(h, t)) continue;
        const WindowOut& out = decode(t, h.carry);
        if (!judge(dut, out).empty()) continue;
        if (std::find(stale.begin(), stale.end(), t) == stale.end()) stale.push_back(t);
        Checks carry = carry_after(out);
        if (std::find(resume.begin(), resume.end(), carry) == resume.end()) resume.push_back(carry);
      }
    }
    std::sort(stale.begin(), stale.end());
    std::string why = first_reason;
    if (!stale.empty() && same_generation) {
      why = "generation " + std::to_string(dut.generation) + " is unchanged but the record matches only " +
            table_names(stale, tables_) + ", not the table in force, " + table_names(candidates, tables_);
    } else if (!stale.empty()) {
      why = "generation " + std::to_string(dut.generation) + " is new but the record matches only the stale " +
            table_names(stale, tables_) + ", where the new generation takes " +
            (candidates.size() == 1 ? table_names(candidates, tables_)
                                    : "one of weight tables " + std::to_string(candidates.front()) + " to " +
                                          std::to_string(candidates.back()));
    }

    // carry on from the design's own carry so that later windows are judged from it
    if (resume.empty()) resume.push_back(Checks());
    hypotheses_.clear();
    for (int t : candidates)
      for (const auto& carry : resume) add(hypotheses_, t, carry);
    generation_ = dut.generation;
    expect.generation = dut.generation;
    return fail(why + "; expected " + expect.str() + ", seen " + dut.str());
  }

  if (next_generation && !same_generation) ++generation_changes_;
  generation_ = dut.generation;
  hypotheses_ = survivors;
  if (dut.failed) {
    ++failures_[dut.cause];
    if (predicted) ++predicted_failures_;
  }
  return "";
}

std::string StreamModel::summary() const {
  std::ostringstream out;
  out << "model: records " << records_ << " (windows " << windows_ << ", final " << finals_ << ", closing "
      << closings_ << "), failed windows: budget " << failures_[kBudget] << ", defect store "
      << failures_[kDefect] << ", edge store " << failures_[kEdge] << ", peel stack " << failures_[kPeel]
      << " (" << predicted_failures_ << " predicted), generation changes " << generation_changes_
      << ", sequence errors " << sequence_errors_ << ", pending " << pending_.size() << ", mismatches "
      << mismatches_;
  return out.str();
}

}  // namespace sar

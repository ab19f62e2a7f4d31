#include "sar_bpd_model.h"

#include <algorithm>
#include <limits>
#include <stdexcept>
#include <utility>

namespace bpd {

// code

namespace {

struct Offset {
  int row;
  int col;
};

constexpr Offset kOffsets[2][6] = {
    {{3, 0}, {0, 1}, {0, 2}, {0, 3}, {1, 0}, {2, 0}},
    {{0, -3}, {-1, 0}, {-2, 0}, {-3, 0}, {0, -1}, {0, -2}},
};

int position(int row, int col) {
  row = ((row % kTorusRows) + kTorusRows) % kTorusRows;
  col = ((col % kTorusCols) + kTorusCols) % kTorusCols;
  return kTorusCols * row + col;
}

}  // namespace

int qubit_of_check(int check_type, int edge, int check) {
  const Offset& o = kOffsets[check_type][edge];
  return position(check / kTorusCols + o.row, check % kTorusCols + o.col);
}

int data_qubit(int check_type, int edge, int check) {
  return qubit_of_check(check_type, edge, check) + (edge >= 3 ? kPositions : 0);
}

int check_of_qubit(int check_type, int edge, int qubit) {
  const Offset& o = kOffsets[check_type][edge];
  return position(qubit / kTorusCols - o.row, qubit % kTorusCols - o.col);
}

// arithmetic

namespace {

// floor division by 2^bits whatever the sign
int shift_down(int value, int bits) {
  return value >= 0 ? value >> bits : -((-value + (1 << bits) - 1) >> bits);
}

}  // namespace

int sat6(int value) { return std::min(31, std::max(-31, value)); }
int sat10(int value) { return std::min(511, std::max(-511, value)); }

int check_magnitude(int alpha, int smallest) { return std::min(31, (alpha * smallest + 4) >> 3); }

int effective_prior(int prior, int marginal, int strength) {
  return sat10(prior + shift_down(strength * (marginal - prior) + 4, 3));
}

int strength_index(int position, int cls, int round, int leg) {
  return (5 * position + 3 * cls + 7 * round + 11 * leg) % 16;
}

int leg_of(const Params& params, int global_iteration, int* iteration) {
  if (global_iteration < params.t0) {
    *iteration = global_iteration;
    return 0;
  }
  int after = global_iteration - params.t0;
  *iteration = after % params.t;
  return 1 + after / params.t;
}

// decoding graph of one window shape

namespace {

constexpr int kSlots = 8;
constexpr int kNone = -1;

struct Graph {
  int rounds = 0;
  bool final_window = false;
  int variables = 0;
  std::vector<int> slot_variable;   // kNone where the edge is absent
  std::vector<int> variable_begin;  // slots of each variable
  std::vector<int> variable_slots;
  std::vector<int> prior_class;    // 0 data, 1 measurement
  std::vector<int> strength_base;  // (5p + 3s + 7t) mod 16
  std::vector<int> present;        // 1 for a variable of the graph
};

Graph build_graph(int check_type, int rounds, bool final_window) {
  Graph g;
  g.rounds = rounds;
  g.final_window = final_window;
  g.variables = kDataQubits * rounds + kPositions * rounds;
  int detectors = kPositions * rounds;
  g.slot_variable.assign(kSlots * detectors, kNone);
  std::vector<std::vector<int>> slots(g.variables);
  g.present.assign(g.variables, 1);
  g.prior_class.assign(g.variables, 0);
  g.strength_base.assign(g.variables, 0);

  for (int t = 0; t < rounds; ++t) {
    for (int c = 0; c < kPositions; ++c) {
      for (int e = 0; e < 6; ++e) {
        int v = data_variable(data_qubit(check_type, e, c), t);
        g.slot_variable[edge_slot(c, t, e)] = v;
        slots[v].push_back(edge_slot(c, t, e));
      }
      if (t > 0) {
        int v = meas_variable(c, t - 1, rounds);
        g.slot_variable[edge_slot(c, t, 6)] = v;
        slots[v].push_back(edge_slot(c, t, 6));
      }
      if (!(final_window && t == rounds - 1)) {
        int v = meas_variable(c, t, rounds);
        g.slot_variable[edge_slot(c, t, 7)] = v;
        slots[v].push_back(edge_slot(c, t, 7));
      }
    }
  }

  for (int t = 0; t < rounds; ++t) {
    for (int q = 0; q < kDataQubits; ++q) {
      int v = data_variable(q, t);
      int cls = q < kPositions ? 0 : 1;
      g.strength_base[v] = (5 * (q % kPositions) + 3 * cls + 7 * t) % 16;
    }
    for (int c = 0; c < kPositions; ++c) {
      int v = meas_variable(c, t, rounds);
      g.prior_class[v] = 1;
      g.strength_base[v] = (5 * c + 3 * 2 + 7 * t) % 16;
      if (final_window && t == rounds - 1) g.present[v] = 0;
    }
  }

  g.variable_begin.assign(g.variables + 1, 0);
  for (int v = 0; v < g.variables; ++v) {
    g.variable_begin[v + 1] = g.variable_begin[v] + static_cast<int>(slots[v].size());
    for (int s : slots[v]) g.variable_slots.push_back(s);
  }
  return g;
}

const Graph& graph(int check_type, int rounds, bool final_window) {
  static std::unique_ptr<Graph> cache[2][kWindowRounds + 1][2];
  if (rounds < 1 || rounds > kWindowRounds) throw std::invalid_argument("window of 1 to 24 rounds");
  auto& slot = cache[check_type & 1][rounds][final_window ? 1 : 0];
  if (!slot) slot = std::make_unique<Graph>(build_graph(check_type & 1, rounds, final_window));
  return *slot;
}

}  // namespace

Decoded decode(int check_type, const std::vector<Row>& detectors, bool final_window,
               const Params& params) {
  return decode(check_type, detectors, final_window, params,
                params.t0 + (params.legs - 1) * params.t - 1, nullptr);
}

Decoded decode(int check_type, const std::vector<Row>& detectors, bool final_window,
               const Params& params, int iteration_limit, DecodeProbe* probe) {
  const int rounds = static_cast<int>(detectors.size());
  const Graph& g = graph(check_type, rounds, final_window);
  const int slots = kSlots * kPositions * rounds;
  const int last = params.t0 + (params.legs - 1) * params.t - 1;
  const int stop = std::min(last, iteration_limit);

  Decoded out;
  out.last_iteration = last;
  out.data.assign(rounds, Mask());
  out.meas.assign(rounds, Row());

  std::vector<uint8_t> detection(kPositions * rounds);
  for (int t = 0; t < rounds; ++t)
    for (int c = 0; c < kPositions; ++c) detection[kPositions * t + c] = detectors[t][c];

  std::vector<int16_t> to_var(slots, 0);
  std::vector<int16_t> to_check(slots, 0);
  std::vector<int16_t> marginal(g.variables, 0);
  std::vector<uint8_t> decision(g.variables, 0);
  const int prior_of_class[2] = {params.prior_data, params.prior_meas};
  if (probe) {
    probe->marginal.clear();
    probe->to_check.clear();
    probe->to_var.clear();
    probe->prior.clear();
  }

  for (int n = 0; n <= stop; ++n) {
    int within = 0;
    int leg = leg_of(params, n, &within);

    // check to variable
    if (n > 0) {
      for (int d = 0; d < kPositions * rounds; ++d) {
        const int base = kSlots * d;
        int smallest = 64, second = 64, where = -1, signs = detection[d];
        for (int e = 0; e < kSlots; ++e) {
          if (g.slot_variable[base + e] == kNone) continue;
          int u = to_check[base + e];
          int magnitude = u < 0 ? -u : u;
          signs ^= u < 0;
          if (magnitude < smallest) {
            second = smallest;
            smallest = magnitude;
            where = e;
          } else if (magnitude < second) {
            second = magnitude;
          }
        }
        for (int e = 0; e < kSlots; ++e) {
          if (g.slot_variable[base + e] == kNone) continue;
          int magnitude = check_magnitude(params.alpha, e == where ? second : smallest);
          bool negative = signs ^ (to_check[base + e] < 0);
          to_var[base + e] = static_cast<int16_t>(negative ? -magnitude : magnitude);
        }
      }
    }

    // variable
    std::vector<int> probe_prior;
    if (probe && n < probe->iterations) probe_prior.assign(g.variables, 0);
    for (int v = 0; v < g.variables; ++v) {
      if (!g.present[v]) continue;
      int prior = prior_of_class[g.prior_class[v]];
      int effective = prior;
      if (n > 0) {
        int strength =
            leg == 0 ? params.strength0 : params.strength[(g.strength_base[v] + 11 * leg) % 16];
        effective = effective_prior(prior, marginal[v], strength);
      }
      if (!probe_prior.empty()) probe_prior[v] = effective;
      int sum = effective;
      for (int k = g.variable_begin[v]; k < g.variable_begin[v + 1]; ++k)
        sum += to_var[g.variable_slots[k]];
      int m = sat10(sum);
      marginal[v] = static_cast<int16_t>(m);
      decision[v] = m < 0;
      for (int k = g.variable_begin[v]; k < g.variable_begin[v + 1]; ++k) {
        int s = g.variable_slots[k];
        to_check[s] = static_cast<int16_t>(sat6(m - to_var[s]));
      }
    }

    if (probe && n < probe->iterations) {
      probe->marginal.emplace_back(marginal.begin(), marginal.end());
      probe->to_check.emplace_back(to_check.begin(), to_check.end());
      probe->to_var.emplace_back(to_var.begin(), to_var.end());
      probe->prior.push_back(probe_prior);
    }

    // convergence
    bool converged = true;
    for (int d = 0; d < kPositions * rounds && converged; ++d) {
      int parity = detection[d];
      for (int e = 0; e < kSlots; ++e) {
        int v = g.slot_variable[kSlots * d + e];
        if (v != kNone) parity ^= decision[v];
      }
      converged = parity == 0;
    }

    out.global_iteration = n;
    out.leg = leg;
    out.iteration = within;
    if (converged) {
      out.converged = true;
      break;
    }
  }

  for (int t = 0; t < rounds; ++t) {
    for (int q = 0; q < kDataQubits; ++q) out.data[t][q] = decision[data_variable(q, t)];
    for (int c = 0; c < kPositions; ++c) out.meas[t][c] = decision[meas_variable(c, t, rounds)];
  }
  if (out.global_iteration < 0) {
    out.leg = 0;
    out.iteration = 0;
  }
  return out;
}

// record

namespace {

void put_bits(Words* words, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b)
    if (value >> b & 1) (*words)[(lsb + b) / 32] |= uint32_t(1) << ((lsb + b) % 32);
}

uint64_t get_bits(const Words& words, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b)
    if (words[(lsb + b) / 32] >> ((lsb + b) % 32) & 1) value |= uint64_t(1) << b;
  return value;
}

}  // namespace

Words Record::pack() const {
  Words words{};
  for (int q = 0; q < kDataQubits; ++q)
    if (flips[q]) put_bits(&words, q, 1, 1);
  put_bits(&words, 144, 12, observables);
  put_bits(&words, 156, 32, first);
  put_bits(&words, 188, 5, static_cast<uint64_t>(rounds));
  put_bits(&words, 193, 1, failed);
  put_bits(&words, 194, 1, final_window);
  put_bits(&words, 195, 1, last);
  put_bits(&words, 196, 2, static_cast<uint64_t>(cause));
  put_bits(&words, 198, 4, static_cast<uint64_t>(leg));
  put_bits(&words, 202, 6, static_cast<uint64_t>(iteration));
  return words;
}

Record Record::unpack(const Words& words) {
  Record r;
  for (int q = 0; q < kDataQubits; ++q) r.flips[q] = get_bits(words, q, 1);
  r.observables = static_cast<uint16_t>(get_bits(words, 144, 12));
  r.first = static_cast<uint32_t>(get_bits(words, 156, 32));
  r.rounds = static_cast<int>(get_bits(words, 188, 5));
  r.failed = get_bits(words, 193, 1);
  r.final_window = get_bits(words, 194, 1);
  r.last = get_bits(words, 195, 1);
  r.cause = static_cast<int>(get_bits(words, 196, 2));
  r.leg = static_cast<int>(get_bits(words, 198, 4));
  r.iteration = static_cast<int>(get_bits(words, 202, 6));
  return r;
}

// the block

namespace {

constexpr uint32_t kIdValue = 0x53425044;
constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();
constexpr int kCounters = 6;
constexpr int kBins = 16;
constexpr int kMaskWords = 5;
constexpr int kSettle = 4;

enum Counter { kWindows, kConverged, kFailed, kBudget, kSeqErr, kBeats };
enum IrqBit { kIrqRecord = 1, kIrqFailed = 2, kIrqBudget = 4, kIrqSeq = 8 };
enum Ingest { kResync, kIdle, kInRun };

struct Entry {
  uint64_t serial = 0;
  bool closing = false;
  uint64_t beat_cycle = 0;
  uint64_t run = 0;
  int window = 0;
  int rounds = 0;
  uint32_t first = 0;
  bool final_window = false;
  std::vector<Row> detection;
};

struct Active {
  Expected expected;
  Row carry_out;
  int frees = 0;
  bool taken = false;
};

// one counter event, applied at the end of cycle
struct Update {
  uint64_t cycle = 0;
  uint32_t counters = 0;  // one bit per counter to increment
  int iteration = -1;     // n + 1 for the iteration histogram
  int64_t latency = -1;
  uint32_t irq = 0;
};

struct Registers {
  bool enable = true;
  uint32_t lat_shift = 0;
  uint32_t iter_shift = 0;
  uint32_t budget = 0x1900;
  uint32_t prior = 0x0C0C;
  uint32_t alpha = 6;
  uint32_t strength0 = 0;
  uint32_t iter = 0x00080810;
  uint32_t table[4] = {0x00031E05, 0x01021F04, 0x01041E05, 0x00021F03};
  uint32_t obs[kObservables][kMaskWords] = {};
  uint32_t irq_enable = 0;
};

struct Counts {
  uint32_t counter[kCounters] = {};
  uint32_t hist_iter[kBins] = {};
  uint32_t hist_lat[kBins] = {};
  uint32_t lat_last = 0;
  uint32_t lat_max = 0;
  uint32_t irq_status = 0;
};

int signed_field(uint32_t value, int width) {
  int v = static_cast<int>(value & ((1u << width) - 1));
  return v >= (1 << (width - 1)) ? v - (1 << width) : v;
}

uint32_t saturating_increment(uint32_t value) { return value == 0xFFFFFFFFu ? value : value + 1; }

bool same_params(const Params& a, const Params& b) {
  return a.prior_data == b.prior_data && a.prior_meas == b.prior_meas && a.alpha == b.alpha &&
         a.strength0 == b.strength0 && a.strength == b.strength && a.t0 == b.t0 && a.t == b.t &&
         a.legs == b.legs && a.budget == b.budget && a.obs_mask == b.obs_mask;
}

Params params_of(const Registers& r) {
  Params p;
  p.prior_data = signed_field(r.prior, 6);
  p.prior_meas = signed_field(r.prior >> 8, 6);
  p.alpha = static_cast<int>(r.alpha & 0xF);
  p.strength0 = signed_field(r.strength0, 5);
  for (int k = 0; k < 16; ++k) p.strength[k] = signed_field(r.table[k / 4] >> (8 * (k % 4)), 5);
  p.t0 = static_cast<int>(r.iter & 0x3F);
  p.t = static_cast<int>(r.iter >> 8 & 0x3F);
  p.legs = static_cast<int>(r.iter >> 16 & 0xF);
  p.budget = static_cast<int>(r.budget & 0xFFFF);
  for (int j = 0; j < kObservables; ++j)
    for (int q = 0; q < kDataQubits; ++q) p.obs_mask[j][q] = r.obs[j][q / 32] >> (q % 32) & 1;
  return p;
}

// byte lanes that hold a register's fields, and the fields' bits
struct Layout {
  uint32_t lanes = 0;
  uint32_t fields = 0;
};

bool is_obs(uint32_t addr, int* j, int* w) {
  if (addr < 0x100 || addr >= 0x100 + 0x20 * kObservables) return false;
  *j = static_cast<int>((addr - 0x100) / 0x20);
  *w = static_cast<int>((addr - 0x100) % 0x20 / 4);
  return *w < kMaskWords;
}

bool is_parameter(uint32_t addr) {
  int j, w;
  return (addr >= 0x00C && addr <= 0x02C) || is_obs(addr, &j, &w);
}

Layout writable_layout(uint32_t addr) {
  int j, w;
  if (is_obs(addr, &j, &w)) return w == 4 ? Layout{0x3, 0xFFFF} : Layout{0xF, 0xFFFFFFFF};
  switch (addr) {
    case 0x004: return {0x3, 0xFF03};
    case 0x00C: return {0x3, 0xFFFF};
    case 0x010: return {0x3, 0x3F3F};
    case 0x014: return {0x1, 0xF};
    case 0x018: return {0x1, 0x1F};
    case 0x01C: return {0x7, 0xF3F3F};
    case 0x020:
    case 0x024:
    case 0x028:
    case 0x02C: return {0xF, 0x1F1F1F1F};
    case 0x050:
    case 0x054: return {0x1, 0xF};
    default: return {};
  }
}

bool readable(uint32_t addr) {
  int j, w;
  if (addr <= 0x054) return true;
  if (addr >= 0x080 && addr < 0x100) return true;
  return is_obs(addr, &j, &w);
}

uint32_t lane_mask(uint32_t strobes) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; ++b)
    if (strobes >> b & 1) mask |= 0xFFu << (8 * b);
  return mask;
}

}  // namespace

struct Model::State {
  int check_type = 0;
  Registers regs;
  Params shadow;
  Counts counts;
  std::vector<Update> updates;

  // ingest
  Ingest ingest = kResync;
  uint32_t expected_index = 0;
  uint64_t run = 0;
  std::vector<Row> run_meas;
  int declared = 0;
  uint64_t ingest_changed = 0;
  uint64_t serial = 0;

  // ring and window queue
  int ring = 0;
  bool accepted_any = false;
  uint64_t last_accept = 0;
  std::deque<std::pair<uint64_t, int>> frees;
  std::deque<Entry> queue;

  // the last window started
  std::optional<Active> active;
  bool have_end = false;
  uint64_t last_end = 0;
  bool have_taken = false;
  uint64_t last_taken = 0;
  Row carry;
  uint64_t settled = 0;
  bool any_report = false;

  bool pending = false;
  uint64_t pending_changed = 0;

  std::string fault;

  // the head's decode for one set of parameters and carry
  struct Cache {
    bool valid = false;
    uint64_t serial = 0;
    Params params;
    Row carry;
    std::optional<Active> result;
  };
  mutable Cache cache;

  void fail(const std::string& why) {
    if (fault.empty()) fault = why;
  }

  std::optional<Active> candidate(uint64_t limit) const;
  Active start(const Entry& entry, uint64_t s) const;
  void settle(uint64_t cycle);
  void commit(const Active& a);

  int ring_rounds(uint64_t cycle) const;
  int queued(uint64_t cycle) const;
  Counts counts_at(uint64_t cycle) const;
  void apply(const Update& u);
  void materialize_before(uint64_t cycle);

  void declare(Entry entry, uint64_t a);
  void accept(uint64_t a, const Row& meas, bool final_round);
  void start_run(uint64_t a, const Row& meas, bool final_round);
  void close_run(uint64_t a);
  void sequence_error(uint64_t a);
};

// the earliest start of the head entry in a cycle after the last report and no later than limit,
// with no transfer reported in between
std::optional<Active> Model::State::candidate(uint64_t limit) const {
  if (queue.empty() || (active && !active->taken) || !regs.enable) return std::nullopt;
  const Entry& head = queue.front();
  uint64_t s = head.beat_cycle + 1;
  if (any_report) s = std::max(s, settled + 1);
  if (have_end) s = std::max(s, last_end + 8);
  if (have_taken) s = std::max(s, last_taken + 1);
  if (s > limit) return std::nullopt;
  Active a = start(head, s);
  return a;
}

Active Model::State::start(const Entry& entry, uint64_t s) const {
  Row carry_in = (entry.closing || entry.window == 0) ? Row() : carry;
  if (!(cache.valid && cache.serial == entry.serial && same_params(cache.params, shadow) &&
        cache.carry == carry_in)) {
    Active a;
    Expected& x = a.expected;
    Record& r = x.record;
    x.beat_cycle = entry.beat_cycle;
    x.closing = entry.closing;
    x.run = entry.run;
    x.window = entry.window;
    x.params = shadow;
    x.carry_in = carry_in;
    r.first = entry.first;
    if (entry.closing) {
      r.rounds = entry.rounds;
      r.failed = true;
      r.last = true;
      r.cause = 3;
      x.end_cycle = 0;
      a.frees = entry.rounds;
    } else {
      const int rounds = entry.rounds;
      const int committed = entry.final_window ? rounds : kCommitRounds;
      const int period = 3 * std::max(rounds, 6);
      const int first_decision = 3 * rounds + 8;
      const int last = shadow.t0 + (shadow.legs - 1) * shadow.t - 1;
      const int limit = shadow.budget >= first_decision
                            ? std::min(last, (shadow.budget - first_decision) / period)
                            : -1;

      x.window_rounds = rounds;
      x.detectors = entry.detection;
      x.detectors[0] ^= carry_in;
      Decoded d = decode(check_type, x.detectors, entry.final_window, shadow, limit, nullptr);
      x.data_decisions = d.data;
      x.meas_decisions = d.meas;
      r.rounds = committed;
      r.final_window = entry.final_window;
      r.last = entry.final_window;
      a.frees = committed;
      uint64_t offset;
      if (d.converged) {
        r.cause = 0;
        r.leg = d.leg;
        r.iteration = d.iteration;
        x.global_iteration = d.global_iteration;
        offset = uint64_t(first_decision) + uint64_t(period) * d.global_iteration;
        for (int t = 0; t < committed; ++t) r.flips ^= d.data[t];
        for (int j = 0; j < kObservables; ++j)
          if ((r.flips & shadow.obs_mask[j]).count() % 2) r.observables |= uint16_t(1) << j;
        if (!entry.final_window) a.carry_out = d.meas[kCommitRounds - 1];
      } else if (limit == last) {
        r.failed = true;
        r.cause = 1;
        offset = uint64_t(first_decision) + uint64_t(period) * last;
      } else {
        r.failed = true;
        r.cause = 2;
        offset = uint64_t(shadow.budget);
      }
      x.end_cycle = offset;
    }
    cache.valid = true;
    cache.serial = entry.serial;
    cache.params = shadow;
    cache.carry = carry_in;
    cache.result = a;
  }

  // the cached result holds the end as an offset from the start
  Active a = *cache.result;
  a.expected.start_cycle = s;
  a.expected.end_cycle = s + a.expected.end_cycle;
  a.expected.valid_cycle = a.expected.end_cycle + 2;
  return a;
}

void Model::State::commit(const Active& a) {
  queue.pop_front();
  active = a;
  active->expected.projected = false;
  have_end = true;
  last_end = a.expected.end_cycle;
  carry = a.carry_out;
  frees.emplace_back(a.expected.end_cycle + 2, a.frees);
  if (pending) pending_changed = a.expected.start_cycle;
  pending = false;
  cache.valid = false;
}

void Model::State::settle(uint64_t cycle) {
  while (auto a = candidate(cycle)) commit(*a);
  settled = std::max(settled, cycle);
  any_report = true;
  while (!frees.empty() && frees.front().first <= cycle) {
    ring -= frees.front().second;
    frees.pop_front();
  }
}

int Model::State::ring_rounds(uint64_t cycle) const {
  int rounds = ring;
  if (accepted_any && last_accept >= cycle) rounds -= 1;
  for (const auto& free : frees)
    if (free.first <= cycle) rounds -= free.second;
  if (auto a = candidate(cycle))
    if (a->expected.end_cycle + 2 <= cycle) rounds -= a->frees;
  return rounds;
}

int Model::State::queued(uint64_t cycle) const {
  int count = 0;
  for (const Entry& e : queue)
    if (e.beat_cycle + 1 <= cycle) ++count;
  if (active && active->expected.start_cycle >= cycle) ++count;
  if (auto a = candidate(cycle))
    if (a->expected.start_cycle < cycle) --count;
  return count;
}

void Model::State::apply(const Update& u) {
  Counts& c = counts;
  for (int k = 0; k < kCounters; ++k)
    if (u.counters >> k & 1) c.counter[k] = saturating_increment(c.counter[k]);
  if (u.iteration >= 0) {
    uint32_t bin = std::min<uint32_t>(uint32_t(u.iteration) >> regs.iter_shift, kBins - 1);
    c.hist_iter[bin] = saturating_increment(c.hist_iter[bin]);
  }
  if (u.latency >= 0) {
    uint32_t latency = static_cast<uint32_t>(u.latency);
    uint32_t bin = std::min<uint32_t>(latency >> regs.lat_shift, kBins - 1);
    c.hist_lat[bin] = saturating_increment(c.hist_lat[bin]);
    c.lat_last = latency;
    c.lat_max = std::max(c.lat_max, latency);
  }
  c.irq_status |= u.irq;
}

// applies every update made at the end of a cycle before cycle
void Model::State::materialize_before(uint64_t cycle) {
  std::vector<Update> later;
  for (const Update& u : updates) {
    if (u.cycle < cycle) {
      apply(u);
    } else {
      later.push_back(u);
    }
  }
  updates.swap(later);
}

Counts Model::State::counts_at(uint64_t cycle) const {
  State copy;
  copy.regs = regs;
  copy.counts = counts;
  for (const Update& u : updates)
    if (u.cycle + 1 <= cycle) copy.apply(u);
  return copy.counts;
}

void Model::State::declare(Entry entry, uint64_t a) {
  entry.serial = ++serial;
  entry.beat_cycle = a;
  entry.run = run;
  queue.push_back(std::move(entry));
}

void Model::State::accept(uint64_t a, const Row& meas, bool final_round) {
  run_meas.push_back(meas);
  ring += 1;
  accepted_any = true;
  last_accept = a;
  const int last = static_cast<int>(run_meas.size()) - 1;
  expected_index = static_cast<uint32_t>(last + 1);

  auto window = [&](int k, int rounds, bool final_window) {
    Entry e;
    e.window = k;
    e.rounds = rounds;
    e.first = static_cast<uint32_t>(kCommitRounds * k);
    e.final_window = final_window;
    for (int t = 0; t < rounds; ++t) {
      int r = kCommitRounds * k + t;
      e.detection.push_back(run_meas[r] ^ (r > 0 ? run_meas[r - 1] : Row()));
    }
    declare(std::move(e), a);
    declared = k + 1;
  };

  if (final_round) {
    int n = last < kWindowRounds ? 0 : (last - kCommitRounds) / kCommitRounds;
    if (declared != n) fail("final window declared out of order");
    window(n, last - kCommitRounds * n + 1, true);
    ingest = kIdle;
    ingest_changed = a;
  } else if (last >= kWindowRounds - 1 && (last - (kWindowRounds - 1)) % kCommitRounds == 0) {
    window((last - (kWindowRounds - 1)) / kCommitRounds, kWindowRounds, false);
  }
}

void Model::State::start_run(uint64_t a, const Row& meas, bool final_round) {
  ++run;
  run_meas.clear();
  declared = 0;
  ingest = kInRun;
  ingest_changed = a;
  accept(a, meas, final_round);
}

void Model::State::close_run(uint64_t a) {
  Entry e;
  e.closing = true;
  e.first = static_cast<uint32_t>(kCommitRounds * declared);
  e.rounds = static_cast<int>(run_meas.size()) - kCommitRounds * declared;
  declare(std::move(e), a);
}

void Model::State::sequence_error(uint64_t a) {
  Update u;
  u.cycle = a + 1;
  u.counters = 1u << kSeqErr;
  u.irq = kIrqSeq;
  updates.push_back(u);
}

Model::Model(int check_type) : state_(std::make_shared<State>()) {
  state_->check_type = check_type & 1;
  state_->shadow = params_of(state_->regs);
}

void Model::reset() {
  auto fresh = std::make_shared<State>();
  fresh->check_type = state_->check_type;
  fresh->shadow = params_of(fresh->regs);
  fresh->settled = state_->settled;
  fresh->any_report = state_->any_report;
  fresh->run = state_->run;
  fresh->serial = state_->serial;
  fresh->fault = state_->fault;
  state_ = fresh;
}

void Model::apb_write(uint64_t cycle, uint32_t addr, uint32_t data, uint32_t strobes) {
  State& s = *state_;
  s.settle(cycle);
  addr &= 0xFFC;
  Layout layout = writable_layout(addr);
  uint32_t lanes = strobes & layout.lanes;
  if (lanes == 0) return;
  uint32_t mask = lane_mask(lanes) & layout.fields;
  auto merge = [&](uint32_t old) { return (old & ~mask) | (data & mask); };

  s.materialize_before(cycle);

  if (is_parameter(addr)) {
    if (!s.pending) s.pending_changed = cycle;
    s.pending = true;
  }

  int j, w;
  if (is_obs(addr, &j, &w)) {
    s.regs.obs[j][w] = merge(s.regs.obs[j][w]);
  } else {
    switch (addr) {
      case 0x004: {
        uint32_t old = (s.regs.enable ? 1u : 0u) | s.regs.lat_shift << 8 | s.regs.iter_shift << 12;
        uint32_t value = merge(old);
        bool clear = (mask & 2) && (data & 2);
        if (clear) {
          // updates made at the end of this cycle are lost, except the interrupt bits
          for (Update& u : s.updates) {
            if (u.cycle != cycle) continue;
            u.counters = 0;
            u.iteration = -1;
            u.latency = -1;
          }
          uint32_t irq_status = s.counts.irq_status;
          s.counts = Counts();
          s.counts.irq_status = irq_status;
        } else {
          s.materialize_before(cycle + 1);
        }
        s.regs.enable = value & 1;
        s.regs.lat_shift = value >> 8 & 0xF;
        s.regs.iter_shift = value >> 12 & 0xF;
        break;
      }
      case 0x00C: s.regs.budget = std::max<uint32_t>(merge(s.regs.budget), 16); break;
      case 0x010: s.regs.prior = merge(s.regs.prior); break;
      case 0x014: s.regs.alpha = merge(s.regs.alpha); break;
      case 0x018: s.regs.strength0 = merge(s.regs.strength0); break;
      case 0x01C: {
        uint32_t value = merge(s.regs.iter);
        if ((value & 0x3F) == 0) value |= 1;
        if ((value >> 8 & 0x3F) == 0) value |= 1u << 8;
        if ((value >> 16 & 0xF) == 0) value |= 1u << 16;
        s.regs.iter = value;
        break;
      }
      case 0x020:
      case 0x024:
      case 0x028:
      case 0x02C: s.regs.table[(addr - 0x020) / 4] = merge(s.regs.table[(addr - 0x020) / 4]); break;
      case 0x050: s.counts.irq_status &= ~(data & mask); break;
      case 0x054: s.regs.irq_enable = merge(s.regs.irq_enable); break;
      default: break;
    }
  }
  s.shadow = params_of(s.regs);
}

bool Model::apb_write_error(uint32_t addr) const {
  addr &= 0xFFC;
  return writable_layout(addr).lanes == 0;
}

uint32_t Model::apb_read(uint64_t cycle, uint32_t addr, bool* error) const {
  const State& s = *state_;
  addr &= 0xFFC;
  if (error) *error = !readable(addr);
  if (!readable(addr)) return 0;
  Counts c = s.counts_at(cycle);
  int j, w;
  if (is_obs(addr, &j, &w)) return s.regs.obs[j][w];
  if (addr >= 0x080 && addr < 0x0C0) return c.hist_iter[(addr - 0x080) / 4];
  if (addr >= 0x0C0 && addr < 0x100) return c.hist_lat[(addr - 0x0C0) / 4];
  if (addr >= 0x030 && addr <= 0x044) return c.counter[(addr - 0x030) / 4];
  switch (addr) {
    case 0x000: return kIdValue;
    case 0x004: return (s.regs.enable ? 1u : 0u) | s.regs.lat_shift << 8 | s.regs.iter_shift << 12;
    case 0x008: {
      uint32_t status = 0;
      if (s.ingest == kResync) status |= 1u << 0;
      if (s.ingest == kInRun) status |= 1u << 1;

      // the window started last, committed or due before cycle
      std::optional<Active> last = s.active;
      bool pending = s.pending;
      if (auto a = s.candidate(cycle)) {
        if (a->expected.start_cycle < cycle) {
          last = a;
          pending = false;
        }
      }
      if (last) {
        const Expected& x = last->expected;
        if (x.start_cycle < cycle && cycle <= x.end_cycle) status |= 1u << 2;
        if (!last->taken && x.valid_cycle <= cycle) status |= 1u << 3;
      }
      if (pending) status |= 1u << 4;
      status |= uint32_t(s.ring_rounds(cycle)) << 8;
      status |= uint32_t(s.queued(cycle)) << 16;
      return status;
    }
    case 0x00C: return s.regs.budget;
    case 0x010: return s.regs.prior;
    case 0x014: return s.regs.alpha;
    case 0x018: return s.regs.strength0;
    case 0x01C: return s.regs.iter;
    case 0x020:
    case 0x024:
    case 0x028:
    case 0x02C: return s.regs.table[(addr - 0x020) / 4];
    case 0x048: return c.lat_last;
    case 0x04C: return c.lat_max;
    case 0x050: return c.irq_status;
    case 0x054: return s.regs.irq_enable;
    default: return 0;
  }
}

uint32_t Model::status_exact_mask(uint64_t cycle) const {
  const State& s = *state_;
  uint32_t mask = 0x3F00u | 0x70000u | (1u << 3);

  // a bit is vouched for when no event that moves it lies within a few cycles
  auto quiet = [&](uint64_t event) { return event > cycle + 1 || event + kSettle <= cycle; };
  bool busy = true;
  bool pending = quiet(s.pending_changed);
  if (s.active) busy = quiet(s.active->expected.start_cycle) && quiet(s.active->expected.end_cycle);
  if (auto a = s.candidate(cycle + 1)) {
    busy = busy && quiet(a->expected.start_cycle) && quiet(a->expected.end_cycle);
    if (s.pending) pending = pending && quiet(a->expected.start_cycle);
  }
  if (quiet(s.ingest_changed)) mask |= 3u;
  if (busy) mask |= 1u << 2;
  if (pending) mask |= 1u << 4;
  return mask;
}

void Model::beat(uint64_t cycle, const Beat& data) {
  State& s = *state_;
  s.settle(cycle);
  if (!tready(cycle))
    s.fail("beat taken in cycle " + std::to_string(cycle) + " while tready is low");

  Update u;
  u.cycle = cycle + 1;
  u.counters = 1u << kBeats;
  s.updates.push_back(u);

  Row meas;
  for (int c = 0; c < kPositions; ++c) meas[c] = data[c / 32] >> (c % 32) & 1;
  bool final_round = data[2] >> (84 - 64) & 1;
  uint32_t index = data[3];

  switch (s.ingest) {
    case kResync:
      if (index == 0) {
        s.start_run(cycle, meas, final_round);
      } else if (final_round) {
        s.ingest = kIdle;
        s.ingest_changed = cycle;
      }
      break;
    case kIdle:
      if (index == 0) {
        s.start_run(cycle, meas, final_round);
      } else {
        s.sequence_error(cycle);
        s.ingest = kResync;
        s.ingest_changed = cycle;
      }
      break;
    case kInRun:
      if (index == s.expected_index) {
        s.accept(cycle, meas, final_round);
      } else {
        s.sequence_error(cycle);
        s.close_run(cycle);
        if (index == 0) {
          s.start_run(cycle, meas, final_round);
        } else {
          s.ingest = kResync;
          s.ingest_changed = cycle;
        }
      }
      break;
  }
}

void Model::record_taken(uint64_t cycle) {
  State& s = *state_;
  s.settle(cycle);
  if (!s.active || s.active->taken) {
    s.fail("record taken in cycle " + std::to_string(cycle) + " with none due");
    return;
  }
  Active& a = *s.active;
  if (cycle < a.expected.valid_cycle)
    s.fail("record taken in cycle " + std::to_string(cycle) + " before its valid cycle " +
           std::to_string(a.expected.valid_cycle));
  a.taken = true;
  s.have_taken = true;
  s.last_taken = cycle;

  const Record& r = a.expected.record;
  Update u;
  u.cycle = cycle + 1;
  u.irq = kIrqRecord;
  if (!a.expected.closing) {
    u.counters |= 1u << kWindows;
    u.latency = static_cast<int64_t>(static_cast<uint32_t>(cycle - a.expected.beat_cycle));
  }
  if (!r.failed) {
    u.counters |= 1u << kConverged;
    u.iteration = a.expected.global_iteration + 1;
  }
  if (r.failed && (r.cause == 1 || r.cause == 2)) {
    u.counters |= 1u << kFailed;
    u.irq |= kIrqFailed;
  }
  if (r.cause == 2) {
    u.counters |= 1u << kBudget;
    u.irq |= kIrqBudget;
  }
  s.updates.push_back(u);
}

std::optional<Expected> Model::next_record() const {
  const State& s = *state_;
  if (s.active && !s.active->taken) return s.active->expected;
  if (auto a = s.candidate(kNever)) {
    a->expected.projected = true;
    return a->expected;
  }
  return std::nullopt;
}

bool Model::tready(uint64_t cycle) const {
  const State& s = *state_;
  return s.ring_rounds(cycle) < kRingRounds && s.queued(cycle) < kQueueDepth;
}

const Params& Model::shadow() const { return state_->shadow; }
int Model::ring_rounds(uint64_t cycle) const { return state_->ring_rounds(cycle); }
int Model::queued(uint64_t cycle) const { return state_->queued(cycle); }

bool Model::irq(uint64_t cycle) const {
  const State& s = *state_;
  return (s.counts_at(cycle).irq_status & s.regs.irq_enable) != 0;
}

int Model::backlog() const {
  const State& s = *state_;
  return static_cast<int>(s.queue.size()) + (s.active && !s.active->taken ? 1 : 0);
}

const std::string& Model::fault() const { return state_->fault; }

}  // namespace bpd

#include "bench.h"

#include <algorithm>
#include <cstdio>

#include "../check/sar_bpd_graph.h"

namespace bpd_top {

std::map<std::string, TestBody>& test_registry() {
  static std::map<std::string, TestBody> registry;
  return registry;
}

static std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

static std::string number(uint64_t value) { return std::to_string(value); }

// register map

bool writable(uint16_t addr) {
  addr &= 0xFFC;
  if (addr == kRegCtrl || (addr >= kRegBudget && addr <= kRegTable + 12)) return true;
  if (addr == kRegIrqStatus || addr == kRegIrqEnable) return true;
  if (addr >= kRegObsMask && addr < kRegObsMask + bpd::kObservables * kObsStride) {
    return (addr - kRegObsMask) % kObsStride < 4 * kObsWords;
  }
  return false;
}

bool mapped(uint16_t addr) {
  addr &= 0xFFC;
  if (writable(addr)) return true;
  if (addr == kRegId || addr == kRegStatus) return true;
  if (addr >= kRegCntWindows && addr <= kRegLatMax) return true;
  return addr >= kRegHistIter && addr < kRegHistLat + 64;
}

std::vector<uint16_t> all_registers() {
  std::vector<uint16_t> out;
  for (uint16_t addr = 0; addr < kRegObsMask + bpd::kObservables * kObsStride; addr += 4) {
    if (mapped(addr)) out.push_back(addr);
  }
  return out;
}

// code geometry

namespace {

struct Offset {
  int row;
  int col;
};

const Offset kOffsets[2][6] = {
    {{3, 0}, {0, 1}, {0, 2}, {0, 3}, {1, 0}, {2, 0}},
    {{0, -3}, {-1, 0}, {-2, 0}, {-3, 0}, {0, -1}, {0, -2}},
};

int wrap(int value, int size) { return ((value % size) + size) % size; }

}  // namespace

int qubit_on_edge(int type, int edge, int check) {
  const Offset& o = kOffsets[type][edge];
  int row = wrap(check / bpd::kTorusCols + o.row, bpd::kTorusRows);
  int col = wrap(check % bpd::kTorusCols + o.col, bpd::kTorusCols);
  return bpd::kTorusCols * row + col + (edge >= 3 ? bpd::kPositions : 0);
}

std::array<int, 3> checks_of_qubit(int type, int qubit) {
  std::array<int, 3> out{};
  int side = qubit >= bpd::kPositions ? 3 : 0;
  int position = qubit % bpd::kPositions;
  for (int k = 0; k < 3; ++k) {
    const Offset& o = kOffsets[type][side + k];
    int row = wrap(position / bpd::kTorusCols - o.row, bpd::kTorusRows);
    int col = wrap(position % bpd::kTorusCols - o.col, bpd::kTorusCols);
    out[k] = bpd::kTorusCols * row + col;
  }
  return out;
}

void Run::data_error(int type, int qubit, int round) {
  for (int c : checks_of_qubit(type, qubit)) events.at(round).flip(c);
}

void Run::meas_error(int check, int round) {
  events.at(round).flip(check);
  if (round + 1 < static_cast<int>(events.size())) events[round + 1].flip(check);
}

std::vector<Row> Run::rows() const {
  std::vector<Row> out;
  Row m;
  for (const Row& d : events) {
    m ^= d;
    out.push_back(m);
  }
  return out;
}

// beats

bpd::Beat pack_beat(uint32_t index, const Row& bits, bool final_round, uint32_t noise) {
  bpd::Beat beat{};
  for (int c = 0; c < bpd::kPositions; ++c) {
    if (bits[c]) beat[c / 32] |= 1u << (c % 32);
  }
  // reserved bits 83:72 and 95:85 carry noise the design must ignore
  beat[2] |= (noise & 0x00000FFFu) << 8;
  beat[2] |= (noise & 0x7FF00000u) << 1;
  if (final_round) beat[2] |= 1u << (kFinalFlagBit - 64);
  beat[3] = index;
  return beat;
}

uint32_t beat_index(const bpd::Beat& beat) { return beat[3]; }

bool beat_final(const bpd::Beat& beat) { return (beat[2] >> (kFinalFlagBit - 64)) & 1; }

Row beat_bits(const bpd::Beat& beat) {
  Row out;
  for (int c = 0; c < bpd::kPositions; ++c) out[c] = (beat[c / 32] >> (c % 32)) & 1;
  return out;
}

// drivers

void ApbMaster::drive(Inputs& in, uint64_t now) {
  if (phase_ == kIdle && !queue_.empty() && now >= queue_.front().at &&
      (in.rst_n || queue_.front().in_reset)) {
    current_ = queue_.front();
    queue_.pop_front();
    phase_ = kSetup;
  } else if (phase_ == kSetup) {
    phase_ = kAccess;
    access_start_ = now;
  }
  in.psel = phase_ != kIdle;
  in.penable = phase_ == kAccess;
  in.pwrite = in.psel && current_.write;
  in.paddr = in.psel ? current_.addr : 0;
  in.pwdata = in.pwrite ? current_.data : 0;
  in.pstrb = in.pwrite ? current_.strb : 0;
  in.pprot = in.psel ? static_cast<uint8_t>(now & 7) : 0;
}

void ApbMaster::observe(const Inputs& in, const Outputs& out, uint64_t now) {
  if (phase_ != kAccess || !in.rst_n || !out.pready) return;
  longest_wait = std::max(longest_wait, now - access_start_);
  phase_ = kIdle;
  if (current_.done) current_.done(out.prdata, out.pslverr, now);
}

void ApbMaster::abandon(uint64_t release) {
  std::deque<ApbAccess> kept;
  for (const auto& access : queue_) {
    if (access.at >= release || access.in_reset) kept.push_back(access);
  }
  queue_.swap(kept);
  if (!current_.in_reset) phase_ = kIdle;
}

void BeatSource::drive(Inputs& in, uint64_t now, Rng& rng) {
  bool ready = !queue_.empty() && queue_.front().at <= now;
  if (ready && !offered_ && gap_left_ == 0 && gap_chance_ > 0 && rng.chance(gap_chance_)) {
    gap_left_ = 1 + rng.below(gap_longest_);
  }
  if (ready && !offered_ && gap_left_ > 0) {
    --gap_left_;
    ready = false;
  }
  in.s_valid = ready;
  in.s_data = ready ? queue_.front().data : bpd::Beat{};
  offered_ = ready;
}

bool BeatSource::observe(const Inputs& in, const Outputs& out) {
  if (!(in.rst_n && in.s_valid && out.s_ready)) return false;
  queue_.pop_front();
  offered_ = false;
  return true;
}

void RecordSink::drive(Inputs& in, uint64_t now, Rng& rng) {
  if (stall_left_ == 0 && stall_chance_ > 0 && rng.chance(stall_chance_)) {
    stall_left_ = 1 + rng.below(stall_longest_);
  }
  bool ready;
  if (held_ || now < hold_until_) {
    ready = false;
  } else if (stall_left_ > 0) {
    --stall_left_;
    ready = false;
  } else {
    ready = chance_ >= 1.0 || rng.chance(chance_);
  }
  in.m_ready = in.rst_n ? ready : rng.chance(0.5);
  if (in.rst_n && !ready) ++low_cycles;
}

// bench

Bench::Bench(const Case& c) : test(c), rng(c.seed), model(kCheckType) {
  std::vector<std::string> plusargs = c.plusargs;
  if (c.integer("random_init", 1)) {
    plusargs.push_back("+sar_ram_random");
    plusargs.push_back("+verilator+rand+reset+2");
    plusargs.push_back("+verilator+seed+" + std::to_string(1 + (c.seed & 0x7ffffff)));
  }
  dut = make_dut(kCheckType, plusargs, c.seed);
  cycle_limit = c.integer("max_cycles", 2000000);
  trace_ = c.integer("trace", 0) != 0;
  independent_ = c.integer("independent", 1) != 0;
  stop_on_assert_ = c.integer("stop_on_assert", 1) != 0;
  source.set_gaps(c.real("gaps", 0.1), static_cast<int>(c.integer("gap_longest", 4)));
  sink.set_ready_chance(c.real("ready", 0.8));
  sink.set_stalls(c.real("stall", 0.002), static_cast<int>(c.integer("stall_longest", 300)));
  reset(static_cast<int>(c.integer("reset_cycles", 6)));
}

Bench::~Bench() {
  if (dut) dut->finish();
}

std::string Bench::describe(const bpd::Record& r) const {
  char text[200];
  std::snprintf(text, sizeof text,
                "first %u rounds %d failed %d final %d last %d cause %d leg %d iteration %d "
                "observables %03x flips %zu",
                r.first, r.rounds, r.failed, r.final_window, r.last, r.cause, r.leg, r.iteration,
                r.observables, r.flips.count());
  return text;
}

void Bench::expected_refresh() {
  if (!stale_) return;
  expected_ = model.next_record();
  stale_ = false;
}

void Bench::compare(const Inputs& in, const Outputs& seen) {
  const std::string at = "cycle " + number(cycle_) + ": ";

  // random start state until the first edge
  if (power_up_ && cycle_ == 0) return;

  if (!in.rst_n) {
    if (seen.s_ready || seen.m_valid || seen.pready || seen.irq) {
      throw Failure(at + "rst_n low, yet s_axis_tready " + number(seen.s_ready) +
                    ", m_axis_tvalid " + number(seen.m_valid) + ", pready " + number(seen.pready) +
                    ", irq " + number(seen.irq));
    }
    return;
  }

  // a record stays valid and stable until it is taken
  if (last_in_.rst_n && last_out_.m_valid && !last_in_.m_ready) {
    if (!seen.m_valid || seen.m_data != last_out_.m_data || seen.m_last != last_out_.m_last) {
      throw Failure(at + "record withdrawn or changed before m_axis_tready, was " +
                    describe(bpd::Record::unpack(last_out_.m_data)));
    }
  }

  bool want_ready = model.tready(cycle_);
  if (seen.s_ready != want_ready) {
    throw Failure(at + "s_axis_tready expected " + number(want_ready) + ", seen " +
                  number(seen.s_ready) + " (ring " + number(model.ring_rounds(cycle_)) +
                  " rounds, " + number(model.queued(cycle_)) + " windows queued)");
  }

  expected_refresh();
  bool want_valid = expected_ && cycle_ >= expected_->valid_cycle;
  if (seen.m_valid != want_valid) {
    std::string want = expected_ ? describe(expected_->record) + ", valid from cycle " +
                                       number(expected_->valid_cycle)
                                 : std::string("no record");
    std::string got = seen.m_valid ? describe(bpd::Record::unpack(seen.m_data)) : "no record";
    throw Failure(at + "m_axis_tvalid expected " + number(want_valid) + ", seen " +
                  number(seen.m_valid) + "; expected " + want + "; seen " + got);
  }
  if (want_valid) {
    bpd::Words words = expected_->record.pack();
    if (seen.m_data != words || seen.m_last != expected_->record.last) {
      bpd::Record got = bpd::Record::unpack(seen.m_data);
      std::string flips;
      Mask diff = got.flips ^ expected_->record.flips;
      for (int q = 0, n = 0; q < bpd::kDataQubits && n < 8; ++q) {
        if (diff[q]) {
          flips += " " + number(q);
          ++n;
        }
      }
      throw Failure(at + "record expected " + describe(expected_->record) + " tlast " +
                    number(expected_->record.last) + ", seen " + describe(got) + " tlast " +
                    number(seen.m_last) + (flips.empty() ? "" : "; flip bits differ at" + flips));
    }
  }

  // Read the model's irq only in the few cycles after a transfer and with an enable set, because
  // its counter state costs more to read the longer a stream runs without a write.
  if (cycle_ <= last_transfer_ + 4) want_irq_ = irq_enable_ != 0 && model.irq(cycle_);
  if (seen.irq != want_irq_) {
    bool error = false;
    throw Failure(at + "irq expected " + number(want_irq_) + ", seen " + number(seen.irq) +
                  " (IRQ_STATUS " + hex(model.apb_read(cycle_, kRegIrqStatus, &error)) +
                  ", IRQ_ENABLE " + hex(model.apb_read(cycle_, kRegIrqEnable, &error)) + ")");
  }

  if (in.psel && in.penable) {
    if (!seen.pready) throw Failure(at + "pready low in an access phase");
    if (in.pwrite) {
      bool want_error = !writable(in.paddr);
      if (want_error != model.apb_write_error(in.paddr)) {
        throw Failure(at + "the model and the register map disagree on writes to " + hex(in.paddr));
      }
      if (seen.pslverr != want_error) {
        throw Failure(at + "write of " + hex(in.pwdata) + " to " + hex(in.paddr) +
                      ": pslverr expected " + number(want_error) + ", seen " +
                      number(seen.pslverr));
      }
    } else {
      bool model_error = false;
      uint32_t want = model.apb_read(cycle_, in.paddr, &model_error);
      if (model_error != !mapped(in.paddr)) {
        throw Failure(at + "the model and the register map disagree on " + hex(in.paddr));
      }

      // STATUS bits that change within a few cycles are left to the model's mask
      uint32_t mask =
          (in.paddr & 0xFFC) == kRegStatus ? model.status_exact_mask(cycle_) : 0xFFFFFFFFu;
      if (seen.pslverr != model_error || (seen.prdata & mask) != (want & mask)) {
        throw Failure(at + "read of " + hex(in.paddr) + ": expected " + hex(want) + " pslverr " +
                      number(model_error) + ", seen " + hex(seen.prdata) + " pslverr " +
                      number(seen.pslverr) + " (mask " + hex(mask) + ")");
      }
    }
  }
}

void Bench::step() {
  in_reset = reset_left_ > 0;
  Inputs in;
  in.rst_n = !in_reset;
  apb.drive(in, cycle_);
  source.drive(in, cycle_, rng);
  sink.drive(in, cycle_, rng);

  Outputs seen = dut->settle(in);
  if (trace_) {
    std::printf(
        "trace %llu: rst_n %d beat %d/%d index %u ready %d record %d/%d apb %d%d%d %03x "
        "%08x/%08x err %d irq %d\n",
        static_cast<unsigned long long>(cycle_), in.rst_n, in.s_valid, seen.s_ready, in.s_data[3],
        in.m_ready, seen.m_valid, seen.m_last, in.psel, in.penable, in.pwrite, in.paddr, in.pwdata,
        seen.prdata, seen.pslverr, seen.irq);
  }
  compare(in, seen);
  if (in.rst_n && !seen.s_ready) ++ready_low;

  // transfers, in one order for every cycle
  uint32_t flags = 0;
  if (!in.rst_n || (in.psel && in.penable && in.pwrite) || (in.s_valid && seen.s_ready) ||
      (seen.m_valid && in.m_ready)) {
    last_transfer_ = cycle_;
  }
  if (in.rst_n) {
    if (in.psel && in.penable && seen.pready && in.pwrite) {
      model.apb_write(cycle_, in.paddr, in.pwdata, in.pstrb);
      shadow_log_.emplace_back(cycle_, model.shadow());
      if ((in.paddr & 0xFFC) == kRegIrqEnable && (in.pstrb & 1)) irq_enable_ = in.pwdata & 0xF;
      write_cycles.push_back(cycle_);
      if ((in.paddr & 0xFFC) == kRegCtrl) {
        uint32_t old = ctrl_log.empty() ? kCtrlEnable : ctrl_log.back().second;
        uint32_t mask = 0;
        for (int k = 0; k < 4; ++k) mask |= ((in.pstrb >> k) & 1u) ? 0xFFu << (8 * k) : 0;
        ctrl_log.emplace_back(cycle_, ((old & ~mask) | (in.pwdata & mask)) & 0xFF01u);
        if ((in.pstrb & 1) && (in.pwdata & kCtrlClear)) counted_from = cycle_;
      }
      stale_ = true;
    }
    if (in.s_valid && seen.s_ready) {
      model.beat(cycle_, in.s_data);
      beat_cycles.push_back(cycle_);
      on_beat(in.s_data);
      stale_ = true;
    }
    if (seen.m_valid && !was_valid_) valid_from_ = cycle_;
    was_valid_ = seen.m_valid;
    if (seen.m_valid && in.m_ready) {
      on_record(seen);
      model.record_taken(cycle_);
      was_valid_ = false;
      stale_ = true;
      if (taken.back().carry) flags |= kFlagCarry;
    }
    if (model.ring_rounds(cycle_) == bpd::kRingRounds) flags |= kFlagRingFull;
    int queued = model.queued(cycle_);
    if (queued >= bpd::kQueueDepth) flags |= kFlagQueueFull;
    if (queued > bpd::kQueueDepth) flags |= kFlagQueueFive;
  } else {
    model.reset();
    shadow_log_.emplace_back(cycle_, model.shadow());
    stale_ = true;
    was_valid_ = false;
    runs_.clear();
    ingest_ = kResync;
    previous_.reset();
    irq_enable_ = 0;
    ctrl_log.clear();
    counted_from = cycle_ + 1;
  }
  if (!model.fault().empty()) throw Failure("cycle " + number(cycle_) + ": " + model.fault());
  apb.observe(in, seen, cycle_);
  source.observe(in, seen);
  last_in_ = in;
  last_out_ = seen;

  if (!taken.empty() && taken.back().cycle == cycle_ && taken.back().start) {
    uint64_t s = taken.back().start;
    for (uint64_t w : write_cycles) {
      if (w == s) flags |= kFlagStartWrite;
      if (w + 1 == s) flags |= kFlagStartBefore;
      if (w == s + 1) flags |= kFlagStartAfter;
    }
  }
  if (flags) dut->flag(flags);
  dut->clock();
  if (stop_on_assert_ && dut->errored()) {
    throw Failure("cycle " + number(cycle_) + ": the simulation stopped on an assertion");
  }
  if (in_reset && --reset_left_ == 0) power_up_ = false;
  ++cycle_;
  if (cycle_ > cycle_limit) {
    throw Failure("watchdog: cycle bound " + number(cycle_limit) + " reached");
  }
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

void Bench::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t from = cycle_;
  while (!done()) {
    if (cycle_ - from > limit) {
      throw Failure("cycle " + number(cycle_) + ": watchdog after " + number(limit) +
                    " cycles waiting for " + what);
    }
    step();
  }
}

void Bench::reset(int cycles) {
  reset_left_ = std::max(cycles, 1);
  apb.abandon(cycle_ + reset_left_);
  while (reset_left_ > 0) step();
}

// the testbench's own ingest, which only sorts beats into runs

void Bench::on_beat(const bpd::Beat& beat) {
  uint32_t index = beat_index(beat);
  bool final_round = beat_final(beat);
  if (ingest_ == kOpen && index == last_index_ + 1) {
    runs_.back().rows.push_back(beat_bits(beat));
    runs_.back().cycles.push_back(cycle_);
    last_index_ = index;
    if (final_round) ingest_ = kBetween;
    return;
  }
  if (ingest_ == kOpen || (ingest_ == kBetween && index != 0)) sequence_errors.push_back(cycle_);
  if (index == 0) {
    runs_.emplace_back();
    runs_.back().rows.push_back(beat_bits(beat));
    runs_.back().cycles.push_back(cycle_);
    ingest_ = final_round ? kBetween : kOpen;
    last_index_ = 0;
    return;
  }
  if (ingest_ == kResync) {
    if (final_round) ingest_ = kBetween;
    return;
  }
  ingest_ = kResync;
}

void Bench::on_record(const Outputs& seen) {
  Taken t;
  t.cycle = cycle_;
  t.valid_from = valid_from_;
  t.record = bpd::Record::unpack(seen.m_data);
  t.expected = *expected_;
  taken.push_back(t);
  check_record(taken.back());
}

// independent checks of a record, from the rounds the testbench sent and the graph of the code
void Bench::check_record(Taken& t) {
  const bpd::Record& r = t.record;
  const std::string what = "record at cycle " + number(t.cycle) + " (" + describe(r) + "): ";
  bool closing = r.cause == kCauseSequence;

  if (r.failed) {
    expect(r.flips.none() && r.observables == 0 && r.leg == 0 && r.iteration == 0,
           what + "a failed record must have zero flip mask, observables, leg and iteration");
    expect(r.cause != kCauseConverged, what + "failed with cause 0");
  } else {
    expect(r.cause == kCauseConverged, what + "converged with a failure cause");
  }
  expect(r.last == (r.final_window || closing), what + "last must be final or closing");
  if (closing) expect(r.failed && !r.final_window, what + "a closing record is failed, not final");
  if (!independent_) return;

  // start rule, the first cycle from a + 1, e' + 8 and h' + 1 on with ENABLE set
  uint64_t lower = t.expected.beat_cycle + 1;
  if (previous_) {
    lower = std::max({lower, previous_->valid_from - 2 + 8, previous_->cycle + 1});
  }
  uint64_t want_start = lower;
  auto enabled = [&](uint64_t cycle) {
    uint32_t value = kCtrlEnable;
    for (const auto& [at, stored] : ctrl_log) {
      if (at < cycle) value = stored;
    }
    return (value & kCtrlEnable) != 0;
  };
  while (!enabled(want_start) && want_start < t.cycle) ++want_start;
  expect(t.expected.start_cycle == want_start, what + "started in cycle " +
                                                   number(t.expected.start_cycle) +
                                                   ", the start rule gives " + number(want_start));
  previous_ = t;

  if (runs_.empty()) {
    expect(false, what + "no run of the testbench is open for it");
    return;
  }
  RunLog& run = runs_.front();
  const uint32_t first = 12u * static_cast<uint32_t>(run.next_window);
  const int held = static_cast<int>(run.rows.size());
  t.closing = closing;
  if (closing) {
    expect(t.valid_from == t.expected.start_cycle + 2,
           what + "a closing record is valid two cycles after its start");
    expect(r.first == first && r.rounds == held - static_cast<int>(first),
           what + "the testbench expects a closing record of rounds " + number(first) + " to " +
               number(held - 1));
    runs_.pop_front();
    return;
  }
  const int rounds = r.final_window ? r.rounds : bpd::kWindowRounds;
  const int committed = r.final_window ? r.rounds : bpd::kCommitRounds;
  if (r.first != first || r.rounds != committed || rounds < 1 ||
      static_cast<int>(first) + rounds > held ||
      (r.final_window && static_cast<int>(first) + rounds != held)) {
    expect(false, what + "the testbench expects window " + number(run.next_window) +
                      " of a run "
                      "of " +
                      number(held) + " rounds accepted so far");
    runs_.pop_front();
    return;
  }

  t.beat = run.cycles[first + rounds - 1];
  expect(t.beat == t.expected.beat_cycle, what + "the window was completed by the beat of cycle " +
                                              number(t.beat) + ", the model says " +
                                              number(t.expected.beat_cycle));

  // detectors of the window, with the carry in window round 0
  std::vector<Row> detectors(rounds);
  for (int k = 0; k < rounds; ++k) {
    int round = static_cast<int>(first) + k;
    detectors[k] = run.rows[round] ^ (round > 0 ? run.rows[round - 1] : Row());
  }
  detectors[0] ^= run.carry;
  const uint64_t pass = 3ull * static_cast<uint64_t>(std::max(rounds, 6));
  const uint64_t lead = 3ull * static_cast<uint64_t>(rounds) + 8;

  // the record cycle follows from the model's start cycle and the parameters in effect there
  auto global = [](const bpd::Params& p, int leg, int iteration) {
    return leg == 0 ? iteration : p.t0 + (leg - 1) * p.t + iteration;
  };
  auto decided = [&](const bpd::Params& p) -> uint64_t {
    if (r.cause == kCauseBudget) return static_cast<uint64_t>(p.budget);
    int n = r.cause == kCauseLegs ? p.t0 + (p.legs - 1) * p.t - 1 : global(p, r.leg, r.iteration);
    return static_cast<uint64_t>(n) * pass + lead;
  };
  const uint64_t start = t.expected.start_cycle;
  const bpd::Params* params = nullptr;
  for (const auto& [cycle, p] : shadow_log_) {
    if (cycle < start) params = &p;
  }
  Row carry;
  if (!params || start <= t.beat) {
    expect(false, what + "start cycle " + number(start) + " before the window was complete");
  } else {
    t.start = start;
    t.params = *params;
    expect(t.valid_from == start + decided(*params) + 2,
           what + "valid from cycle " + number(t.valid_from) + ", the start in cycle " +
               number(start) + " gives " + number(start + decided(*params) + 2));
    const uint64_t budget = static_cast<uint64_t>(params->budget);
    if (r.failed) {
      bpd::Decoded decoded = bpd::decode(kCheckType, detectors, r.final_window, *params);
      const uint64_t end = static_cast<uint64_t>(decoded.global_iteration) * pass + lead;
      if (r.cause == kCauseBudget) {
        expect(end > budget, what + "ended by the budget, yet its decision falls at s + " +
                                 number(end) + " within BUDGET " + number(budget));
      } else {
        expect(!decoded.converged, what + "cause legs, yet the decoder converges");
        expect(end <= budget, what + "cause legs after the budget");
      }
    } else {
      t.global_iteration = global(*params, r.leg, r.iteration);
      expect(decided(*params) <= budget, what + "converged after the budget");
      expect(t.global_iteration == t.expected.global_iteration,
             what + "converging iteration differs from the model's");

      // the model's decisions through the graph of the code
      const auto& data = t.expected.data_decisions;
      const auto& meas = t.expected.meas_decisions;
      if (static_cast<int>(data.size()) != rounds || static_cast<int>(meas.size()) != rounds) {
        expect(false, what + "the model gives no decisions for every window round");
      } else {
        std::vector<Row> events = bpd_check::window_events(kCheckType, data, meas, r.final_window);
        if (events != detectors) {
          int round = 0;
          while (round < rounds && events[round] == detectors[round]) ++round;
          expect(false, what +
                            "the decisions do not reproduce the detection events, first in "
                            "window round " +
                            number(round) +
                            (t.expected.detectors == detectors
                                 ? std::string()
                                 : std::string(" (the model's detectors differ as well)")));
        }
        Mask flips;
        for (int k = 0; k < committed; ++k) flips ^= data[k];
        expect(flips == r.flips, what + "flip mask is not the xor of the committed decisions");
        uint16_t observables = 0;
        for (int j = 0; j < bpd::kObservables; ++j) {
          if ((r.flips & params->obs_mask[j]).count() & 1) observables |= 1u << j;
        }
        expect(observables == r.observables, what + "observables are not the mask parities");
        if (!r.final_window) carry = meas[bpd::kCommitRounds - 1];
      }
    }
  }
  t.carry = carry.any();
  run.carry = carry;
  ++run.next_window;
  if (r.final_window) runs_.pop_front();
}

// register access

uint32_t Bench::read(uint16_t addr, bool* error) {
  bool done = false;
  uint32_t value = 0;
  bool slverr = false;
  ApbAccess access;
  access.addr = addr;
  access.done = [&](uint32_t rdata, bool err, uint64_t) {
    value = rdata;
    slverr = err;
    done = true;
  };
  apb.push(access);
  run_until([&] { return done; }, 64, "the APB read of " + hex(addr));
  if (error) *error = slverr;
  return value;
}

void Bench::write(uint16_t addr, uint32_t data, uint8_t strb, bool* error) {
  bool done = false;
  bool slverr = false;
  ApbAccess access;
  access.write = true;
  access.addr = addr;
  access.data = data;
  access.strb = strb;
  access.done = [&](uint32_t, bool err, uint64_t) {
    slverr = err;
    done = true;
  };
  apb.push(access);
  run_until([&] { return done; }, 64, "the APB write of " + hex(addr));
  if (error) *error = slverr;
}

void Bench::write_ok(uint16_t addr, uint32_t data, const std::string& what) {
  bool error = false;
  write(addr, data, 0xF, &error);
  expect(!error, what + ": write of " + hex(data) + " to " + hex(addr) + " gave pslverr");
}

void Bench::queue_write(uint64_t at, uint16_t addr, uint32_t data,
                        std::function<void(uint64_t)> done) {
  ApbAccess access;
  access.write = true;
  access.addr = addr;
  access.data = data;
  access.at = at;
  access.done = [done](uint32_t, bool, uint64_t cycle) {
    if (done) done(cycle);
  };
  apb.push(access);
}

static uint32_t field(int value, int bits, int shift) {
  return (static_cast<uint32_t>(value) & ((1u << bits) - 1)) << shift;
}

void Bench::set_params(const bpd::Params& p) {
  write_ok(kRegBudget, static_cast<uint32_t>(p.budget), "BUDGET");
  write_ok(kRegPrior, field(p.prior_data, 6, 0) | field(p.prior_meas, 6, 8), "PRIOR");
  write_ok(kRegAlpha, field(p.alpha, 4, 0), "ALPHA");
  write_ok(kRegStrength0, field(p.strength0, 5, 0), "STRENGTH0");
  write_ok(kRegIter, field(p.t0, 6, 0) | field(p.t, 6, 8) | field(p.legs, 4, 16), "ITER");
  for (int w = 0; w < 4; ++w) {
    uint32_t word = 0;
    for (int b = 0; b < 4; ++b) word |= field(p.strength[4 * w + b], 5, 8 * b);
    write_ok(static_cast<uint16_t>(kRegTable + 4 * w), word, "STRENGTH_TABLE");
  }
  for (int j = 0; j < bpd::kObservables; ++j) {
    for (int w = 0; w < kObsWords; ++w) {
      uint32_t word = 0;
      for (int b = 0; b < 32 && 32 * w + b < bpd::kDataQubits; ++b) {
        if (p.obs_mask[j][32 * w + b]) word |= 1u << b;
      }
      write_ok(static_cast<uint16_t>(kRegObsMask + kObsStride * j + 4 * w), word, "OBS_MASK");
    }
  }
}

// rounds

void Bench::round(uint64_t at, uint32_t index, const Row& bits, bool final_round) {
  source.push(at, pack_beat(index, bits, final_round, static_cast<uint32_t>(rng.next())));
  ++beats_offered;
}

uint64_t Bench::send(const std::vector<Row>& rows, uint32_t first, bool final_run, uint64_t at,
                     uint64_t period) {
  for (size_t k = 0; k < rows.size(); ++k) {
    round(at + k * period, first + static_cast<uint32_t>(k), rows[k],
          final_run && k + 1 == rows.size());
  }
  return at + rows.size() * period;
}

bool Bench::quiet() const {
  return source.idle() && !expected_ && !last_out_.m_valid && apb.idle();
}

void Bench::drain(uint64_t limit, const std::string& what) {
  run_until(
      [&] {
        expected_refresh();
        return quiet();
      },
      limit, what);
  run(4);
}

// checks and results

void Bench::check_registers(const std::string& when) {
  run(4);
  for (uint16_t addr : all_registers()) read(addr);
  uint32_t id = read(kRegId);
  expect(id == kIdValue, when + ": ID reads " + hex(id));
  check_counters(when);
}

// counters and histograms worked out from the transfers the testbench saw
void Bench::check_counters(const std::string& when) {
  std::map<uint16_t, uint32_t> want;
  for (uint16_t addr = kRegCntWindows; addr <= kRegLatMax; addr += 4) want[addr] = 0;
  for (int k = 0; k < 16; ++k) {
    want[static_cast<uint16_t>(kRegHistIter + 4 * k)] = 0;
    want[static_cast<uint16_t>(kRegHistLat + 4 * k)] = 0;
  }
  auto ctrl_at = [&](uint64_t cycle) {
    uint32_t value = kCtrlEnable;
    for (const auto& [at, stored] : ctrl_log) {
      if (at < cycle) value = stored;
    }
    return value;
  };
  bool iterations_known = independent_;
  for (const Taken& t : taken) {
    if (t.cycle < counted_from) continue;
    const bpd::Record& r = t.record;
    uint32_t ctrl = ctrl_at(t.cycle + 1);
    if (!t.closing) {
      ++want[kRegCntWindows];
      uint64_t latency = (t.cycle - t.expected.beat_cycle) & 0xFFFFFFFFu;
      want[kRegLatLast] = static_cast<uint32_t>(latency);
      want[kRegLatMax] = std::max<uint32_t>(want[kRegLatMax], static_cast<uint32_t>(latency));
      uint64_t bin = std::min<uint64_t>(latency >> ((ctrl >> kCtrlLatShift) & 15), 15);
      ++want[static_cast<uint16_t>(kRegHistLat + 4 * bin)];
    }
    if (!r.failed) {
      ++want[kRegCntConverged];
      if (t.global_iteration >= 0) {
        uint64_t bin = std::min<uint64_t>(
            static_cast<uint64_t>(t.global_iteration + 1) >> ((ctrl >> kCtrlIterShift) & 15), 15);
        ++want[static_cast<uint16_t>(kRegHistIter + 4 * bin)];
      } else {
        iterations_known = false;
      }
    }
    if (r.failed && (r.cause == kCauseLegs || r.cause == kCauseBudget)) ++want[kRegCntFailed];
    if (r.cause == kCauseBudget) ++want[kRegCntBudget];
  }
  for (uint64_t cycle : beat_cycles) want[kRegCntBeats] += cycle >= counted_from;
  for (uint64_t cycle : sequence_errors) want[kRegCntSeqErr] += cycle >= counted_from;
  if (!iterations_known) {
    for (int k = 0; k < 16; ++k) want.erase(static_cast<uint16_t>(kRegHistIter + 4 * k));
  }
  for (const auto& [addr, value] : want) {
    uint32_t seen = read(addr);
    expect(seen == value, when + ": register " + hex(addr) + " reads " + number(seen) +
                              ", the testbench counts " + number(value));
  }
}

void Bench::expect(bool ok, const std::string& text) {
  if (ok) return;
  std::string line = "cycle " + number(cycle_) + ": " + text;
  if (errors.size() < 20) std::printf("error: %s\n", line.c_str());
  errors.push_back(line);
}

void Bench::target(const std::string& name, double measured, double limit, bool at_least) {
  bool pass = at_least ? measured >= limit : measured <= limit;
  std::printf("target %s: measured %g, %s %g, %s\n", name.c_str(), measured,
              at_least ? "at least" : "limit", limit, pass ? "pass" : "FAIL");
  if (!pass) expect(false, "target " + name + " missed");
}

void Bench::note(const std::string& text) { std::printf("note: %s\n", text.c_str()); }

bool Bench::finish() {
  if (!stop_on_assert_ && dut->errored()) expect(false, "an assertion failed during the case");
  size_t failed = 0;
  for (const auto& t : taken) failed += t.record.failed;
  std::printf(
      "cycles %llu, beats %zu of %llu, records %zu (%zu failed), tready low %llu, "
      "longest APB access %llu\n",
      static_cast<unsigned long long>(cycle_), beat_cycles.size(),
      static_cast<unsigned long long>(beats_offered), taken.size(), failed,
      static_cast<unsigned long long>(ready_low),
      static_cast<unsigned long long>(apb.longest_wait));
  return errors.empty();
}

// the dry build plays a second copy of the model at the pins in place of the design
#ifdef BPD_DRY
class ModelDut : public Dut {
 public:
  explicit ModelDut(int check_type) : model_(check_type) {}

  Outputs settle(const Inputs& in) override {
    in_ = in;
    Outputs out;
    if (in.rst_n) {
      if (stale_) {
        next_ = model_.next_record();
        stale_ = false;
      }
      out.s_ready = model_.tready(cycle_);
      if (next_ && cycle_ >= next_->valid_cycle) {
        out.m_valid = true;
        out.m_data = next_->record.pack();
        out.m_last = next_->record.last;
      }
      bool error = false;
      if (cycle_ <= changed_ + 4) irq_ = enable_ != 0 && model_.irq(cycle_);
      out.irq = irq_;
      out.pready = true;
      if (in.psel && in.penable) {
        if (in.pwrite) {
          out.pslverr = model_.apb_write_error(in.paddr);
        } else {
          out.prdata = model_.apb_read(cycle_, in.paddr, &error);
          out.pslverr = error;
        }
      }
    }
    out_ = out;
    return out;
  }

  void clock() override {
    if (!in_.rst_n) {
      model_.reset();
      stale_ = true;
      changed_ = cycle_;
      enable_ = 0;
    } else {
      if (in_.psel && in_.penable && in_.pwrite) {
        model_.apb_write(cycle_, in_.paddr, in_.pwdata, in_.pstrb);
        if ((in_.paddr & 0xFFC) == kRegIrqEnable && (in_.pstrb & 1)) enable_ = in_.pwdata & 0xF;
        stale_ = true;
      }
      if (in_.s_valid && out_.s_ready) {
        model_.beat(cycle_, in_.s_data);
        stale_ = true;
      }
      if (out_.m_valid && in_.m_ready) {
        model_.record_taken(cycle_);
        stale_ = true;
      }
      if (stale_) changed_ = cycle_;
    }
    ++cycle_;
  }

  const char* name() const override { return "model"; }

 private:
  bpd::Model model_;
  Inputs in_;
  Outputs out_;
  std::optional<bpd::Expected> next_;
  bool stale_ = true;
  bool irq_ = false;
  uint32_t enable_ = 0;
  uint64_t changed_ = 0;
  uint64_t cycle_ = 0;
};

std::unique_ptr<Dut> make_dut(int check_type, const std::vector<std::string>&, uint64_t) {
  return std::make_unique<ModelDut>(check_type);
}
#endif

}  // namespace bpd_top

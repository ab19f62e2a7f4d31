#include "bench.h"

#include <algorithm>
#include <cstdio>

namespace rfs_top {

std::map<std::string, TestBody>& test_registry() {
  static std::map<std::string, TestBody> registry;
  return registry;
}

// stimulus formats

void Record::pack(uint32_t* words) const {
  for (int k = 0; k < 8; ++k) words[k] = 0;
  for (int q = 0; q < kDataQubits; ++q) {
    if (get_bit(flips, q)) words[q / 32] |= 1u << (q % 32);
  }
  if (failed) words[170 / 32] |= 1u << (170 % 32);
  words[212 / 32] |= static_cast<uint32_t>(rounds & 0x1F) << (212 % 32);
}

uint64_t Beat::data() const {
  return static_cast<uint64_t>(qubit) | static_cast<uint64_t>(reserved) << 16 |
         static_cast<uint64_t>(static_cast<uint16_t>(i)) << 32 |
         static_cast<uint64_t>(static_cast<uint16_t>(q)) << 48;
}

// drivers

void ApbMaster::drive(rfs::Inputs& in, uint64_t now) {
  if (!in.rst_n) {
    phase_ = kIdle;
  } else if (phase_ == kIdle && !queue_.empty() && now >= queue_.front().at) {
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

void ApbMaster::observe(const rfs::Inputs& in, const rfs::Outputs& out, uint64_t now) {
  if (phase_ != kAccess || !in.rst_n || !out.pready) return;
  longest_wait = std::max(longest_wait, now - access_start_);
  phase_ = kIdle;
  if (current_.done) current_.done(out.prdata, out.pslverr, now);
}

void IqSource::drive(rfs::Inputs& in, uint64_t now) {
  in.iq_valid = in.rst_n && !queue_.empty() && queue_.front().at <= now;
  in.iq_data = in.iq_valid ? queue_.front().data() : 0;
}

bool IqSource::observe(const rfs::Inputs& in, const rfs::Outputs& out, uint64_t now) {
  if (!(in.rst_n && in.iq_valid && out.iq_ready)) return false;
  taken.push_back({now, in.iq_data});
  queue_.pop_front();
  return true;
}

void RecordSource::push(uint64_t at, const Record& record) {
  Item item;
  item.at = at;
  record.pack(item.words);
  item.last = record.last;
  queue_.push_back(item);
}

void RecordSource::drive(rfs::Inputs& in, int type, uint64_t now) {
  bool valid = in.rst_n && !queue_.empty() && queue_.front().at <= now;
  in.rec_valid[type] = valid;
  for (int k = 0; k < 8; ++k) in.rec_data[type][k] = valid ? queue_.front().words[k] : 0;
  in.rec_last[type] = valid && queue_.front().last;
}

bool RecordSource::observe(const rfs::Inputs& in, const rfs::Outputs& out, int type,
                           uint64_t now) {
  if (!(in.rst_n && in.rec_valid[type] && out.rec_ready[type])) return false;
  taken.push_back(now);
  queue_.pop_front();
  return true;
}

void RoundSink::drive(rfs::Inputs& in, int type, uint64_t now, Rng& rng) {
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
  in.syn_ready[type] = in.rst_n ? ready : rng.chance(0.5);
  if (in.rst_n && !ready) ++low_cycles;
}

void RoundSink::observe(const rfs::Inputs& in, const rfs::Outputs& out, int type, uint64_t now) {
  if (!in.rst_n) {
    was_valid = false;
    return;
  }
  if (out.syn_valid[type] && !was_valid) valid_from = now;
  was_valid = out.syn_valid[type];
  if (out.syn_valid[type] && in.syn_ready[type]) {
    RoundBeat beat;
    beat.valid_from = valid_from;
    beat.cycle = now;
    for (int k = 0; k < 4; ++k) beat.words[k] = out.syn_data[type][k];
    taken.push_back(beat);
    was_valid = false;
  }
}

// bench

Bench::Bench(const Case& c) : test(c), rng(c.seed) {
  std::vector<std::string> plusargs = c.plusargs;
  if (c.integer("random_init", 1)) {
    plusargs.push_back("+sar_ram_random");
    plusargs.push_back("+verilator+rand+reset+2");
    plusargs.push_back("+verilator+seed+" + std::to_string(1 + (c.seed & 0x7ffffff)));
  }
  dut = make_dut(plusargs, c.seed);
  cycle_limit = c.integer("max_cycles", 2000000);
  trace_ = c.integer("trace", 0) != 0;
  stop_on_assert_ = c.integer("stop_on_assert", 1) != 0;
  reset(static_cast<int>(c.integer("reset_cycles", 6)));
}

Bench::~Bench() {
  if (dut) dut->finish();
}

static std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

void Bench::compare(const rfs::Outputs& want, const rfs::Outputs& seen, const rfs::Inputs& in) {
  std::string pin;
  uint64_t expected = 0;
  uint64_t got = 0;
  auto check = [&](const std::string& name, uint64_t a, uint64_t b) {
    if (pin.empty() && a != b) {
      pin = name;
      expected = a;
      got = b;
    }
  };
  check("s_iq_tready", want.iq_ready, seen.iq_ready);
  check("s_rec_x_tready", want.rec_ready[0], seen.rec_ready[0]);
  check("s_rec_z_tready", want.rec_ready[1], seen.rec_ready[1]);
  if (power_up_ && cycle_ == 0) {
    if (!pin.empty()) throw Failure("cycle 0: pin " + pin + " expected " + hex(expected));
    return;
  }
  const char* syn_names[2] = {"m_syn_x", "m_syn_z"};
  for (int t = 0; t < 2; ++t) {
    check(std::string(syn_names[t]) + "_tvalid", want.syn_valid[t], seen.syn_valid[t]);
    if (want.syn_valid[t] && seen.syn_valid[t]) {
      for (int k = 0; k < 4; ++k) {
        check(std::string(syn_names[t]) + "_tdata[" + std::to_string(32 * k + 31) + ":" +
                  std::to_string(32 * k) + "]",
              want.syn_data[t][k], seen.syn_data[t][k]);
      }
    }
  }
  check("ev_valid", want.ev_valid, seen.ev_valid);
  for (int p = 0; p < kPorts; ++p) {
    check("ev_mask port " + std::to_string(p), want.ev_mask[p], seen.ev_mask[p]);
    check("ev_code port " + std::to_string(p), want.ev_code[p], seen.ev_code[p]);
  }
  check("irq", want.irq, seen.irq);
  bool access = in.rst_n && in.psel && in.penable;
  if (!in.rst_n || access) check("pready", want.pready, seen.pready);
  if (access && want.pready && seen.pready) {
    check("pslverr", want.pslverr, seen.pslverr);
    if (!in.pwrite) {
      check("prdata (mask " + hex(want.prdata_mask) + ", paddr " + hex(in.paddr) + ")",
            want.prdata & want.prdata_mask, seen.prdata & want.prdata_mask);
    }
  }
  if (!pin.empty()) {
    throw Failure("cycle " + std::to_string(cycle_) + ": pin " + pin + " expected " +
                  hex(expected) + ", seen " + hex(got));
  }
}

void Bench::step() {
  in_reset = reset_left_ > 0;
  rfs::Inputs in;
  in.rst_n = !in_reset;
  apb.drive(in, cycle_);
  iq_source.drive(in, cycle_);
  for (int t = 0; t < 2; ++t) {
    records[t].drive(in, t, cycle_);
    sinks[t].drive(in, t, cycle_, rng);
  }
  for (const auto& window : trig_windows) {
    if (cycle_ >= window.first && cycle_ < window.second) in.trig_in = true;
  }

  rfs::Outputs seen = dut->settle(in);
  rfs::Outputs want = model.step(in);
  if (trace_) {
    std::printf("trace %llu: rst_n %d iq %d/%llx ev %04x syn %d%d ready %d%d psel %d pen %d "
                "paddr %04x pready %d/%d prdata %08x/%08x state %d\n",
                static_cast<unsigned long long>(cycle_), in.rst_n, in.iq_valid,
                static_cast<unsigned long long>(in.iq_data), seen.ev_valid, seen.syn_valid[0],
                seen.syn_valid[1], in.syn_ready[0], in.syn_ready[1], in.psel, in.penable,
                in.paddr, want.pready, seen.pready, want.prdata, seen.prdata, model.state());
  }
  compare(want, seen, in);

  // stream rules that hold whatever the model says
  for (int t = 0; t < 2; ++t) {
    if (in.rst_n && last_in.rst_n && last_out.syn_valid[t] && !last_in.syn_ready[t] &&
        !in_reset) {
      bool same = seen.syn_valid[t];
      for (int k = 0; k < 4 && same; ++k) same = seen.syn_data[t][k] == last_out.syn_data[t][k];
      if (!same) expect(false, std::string(t ? "m_syn_z" : "m_syn_x") +
                                   " beat changed or withdrawn before tready");
    }
  }
  if (in.rst_n && !seen.iq_ready) ++iq_ready_low;
  if (!in.rst_n && !power_up_ && (seen.ev_valid || seen.syn_valid[0] || seen.syn_valid[1] ||
                                  seen.pready || seen.irq)) {
    expect(false, "an output is high while rst_n is low");
  }

  apb.observe(in, seen, cycle_);
  iq_source.observe(in, seen, cycle_);
  for (int t = 0; t < 2; ++t) {
    records[t].observe(in, seen, t, cycle_);
    sinks[t].observe(in, seen, t, cycle_);
  }
  for (int p = 0; p < kPorts && in.rst_n; ++p) {
    if ((seen.ev_valid >> p) & 1) events.push_back({cycle_, p, seen.ev_mask[p], seen.ev_code[p]});
  }
  last_in = in;
  last_out = seen;

  dut->clock();
  if (stop_on_assert_ && dut->errored()) {
    throw Failure("cycle " + std::to_string(cycle_) + ": the simulation stopped on an assertion");
  }
  if (in_reset && --reset_left_ == 0) power_up_ = false;
  ++cycle_;
  if (cycle_ > cycle_limit) {
    throw Failure("watchdog: cycle bound " + std::to_string(cycle_limit) + " reached");
  }
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

void Bench::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t from = cycle_;
  while (!done()) {
    if (cycle_ - from > limit) {
      throw Failure("cycle " + std::to_string(cycle_) + ": watchdog after " +
                    std::to_string(limit) + " cycles waiting for " + what);
    }
    step();
  }
}

void Bench::reset(int cycles) {
  reset_left_ = std::max(cycles, 1);
  apb.abandon(cycle_ + reset_left_);
  while (reset_left_ > 0) step();
  ctrl_stored = 0;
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

uint64_t Bench::write_at(uint16_t addr, uint32_t data, bool* error) {
  write(addr, data, 0xF, error);
  return cycle_ - 1;
}

void Bench::write_ok(uint16_t addr, uint32_t data, const std::string& what) {
  bool error = false;
  write(addr, data, 0xF, &error);
  expect(!error, what + ": write of " + hex(data) + " to " + hex(addr) + " gave pslverr");
}

void Bench::write_fails(uint16_t addr, uint32_t data, const std::string& what, uint8_t strb) {
  bool error = false;
  write(addr, data, strb, &error);
  expect(error, what + ": write of " + hex(data) + " to " + hex(addr) + " gave no pslverr");
}

void Bench::load_word(uint16_t addr, uint64_t word) {
  write_ok(kRegProgram + 8 * addr, static_cast<uint32_t>(word), "program");
  write_ok(kRegProgram + 8 * addr + 4, static_cast<uint32_t>(word >> 32), "program");
}

void Bench::load(const Program& program) {
  for (size_t k = 0; k < program.words.size(); ++k) {
    load_word(static_cast<uint16_t>(program.base + k), program.words[k]);
  }
}

void Bench::set_table(int qubit, int16_t wi, int16_t wq, int32_t th) {
  write_ok(kRegTable + 8 * qubit,
           static_cast<uint16_t>(wi) | static_cast<uint32_t>(static_cast<uint16_t>(wq)) << 16,
           "table");
  write_ok(kRegTable + 8 * qubit + 4, static_cast<uint32_t>(th), "table");
}

void Bench::set_group(int group, const QubitSet& bits) {
  for (int k = 0; k < 11; ++k) {
    uint32_t word = 0;
    for (int b = 0; b < 32 && 32 * k + b < kQubits; ++b) {
      if (get_bit(bits, 32 * k + b)) word |= 1u << b;
    }
    write_ok(kRegGroup + 0x40 * group + 4 * k, word, "group");
  }
}

void Bench::set_ctrl(uint32_t stored) {
  ctrl_stored = stored & (kCtrlArm | kCtrlReadoutEn);
  write_ok(kRegCtrl, ctrl_stored, "CTRL");
}

uint64_t Bench::start(uint16_t entry) {
  write_ok(kRegEntry, entry, "ENTRY");
  bool error = false;
  start_cycle = write_at(kRegCtrl, ctrl_stored | kCtrlStart, &error);
  expect(!error, "start gave pslverr");
  return start_cycle;
}

void Bench::wait_stopped(uint64_t limit, const std::string& what) {
  run_until([&] { return model.state() == 0; }, limit, what);
}

void Bench::expect_halt(int cause, const std::string& what) {
  uint32_t value = read(kRegStatus);
  int seen_cause = (value >> 4) & 7;
  expect((value & 3) == 0, what + ": STATUS.STATE " + std::to_string(value & 3) + ", expected 0");
  expect(seen_cause == cause, what + ": STATUS.CAUSE " + std::to_string(seen_cause) +
                                  ", expected " + std::to_string(cause));
}

void Bench::check_end(const std::string& when) {
  run(4);
  const uint16_t regs[] = {kRegId,       kRegCtrl,       kRegStatus,   kRegEntry,
                           kRegTimeout,  kRegIrqEnable,  kRegIrqStatus, kRegHaltTimeLo,
                           kRegHaltTimeHi, kRegSentX,    kRegCoveredX, kRegSentZ,
                           kRegCoveredZ};
  for (uint16_t addr : regs) read(addr);
  for (int k = 0; k < kCounters; ++k) read(kRegCounters + 4 * k);
  for (int k = 0; k < 6; ++k) {
    read(kRegFrameX + 4 * k);
    read(kRegFrameZ + 4 * k);
  }
  uint32_t id = read(kRegId);
  expect(id == 0x52465331, when + ": ID reads " + hex(id));
}

// checks and results

void Bench::expect(bool ok, const std::string& text) {
  if (ok) return;
  std::string line = "cycle " + std::to_string(cycle_) + ": " + text;
  if (errors.size() < 20) std::printf("error: %s\n", line.c_str());
  errors.push_back(line);
}

void Bench::expect_events(const std::vector<EventSeen>& want, size_t from) {
  std::vector<EventSeen> sorted = want;
  auto order = [](const EventSeen& a, const EventSeen& b) {
    return a.cycle != b.cycle ? a.cycle < b.cycle : a.port < b.port;
  };
  std::sort(sorted.begin(), sorted.end(), order);
  std::vector<EventSeen> seen(events.begin() + std::min(from, events.size()), events.end());
  std::sort(seen.begin(), seen.end(), order);
  size_t n = std::min(sorted.size(), seen.size());
  for (size_t k = 0; k < n; ++k) {
    const EventSeen& a = sorted[k];
    const EventSeen& b = seen[k];
    if (a.cycle != b.cycle || a.port != b.port || a.mask != b.mask || a.code != b.code) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "event %zu: expected port %d cycle %llu mask 0x%08x code 0x%02x, seen port %d "
                    "cycle %llu mask 0x%08x code 0x%02x",
                    k, a.port, static_cast<unsigned long long>(a.cycle), a.mask, a.code, b.port,
                    static_cast<unsigned long long>(b.cycle), b.mask, b.code);
      expect(false, text);
      return;
    }
  }
  expect(sorted.size() == seen.size(), std::to_string(sorted.size()) + " events expected, " +
                                           std::to_string(seen.size()) + " seen");
}

void Bench::target(const std::string& name, double measured, double limit) {
  bool pass = measured <= limit;
  std::printf("target %s: measured %g, limit %g, %s\n", name.c_str(), measured, limit,
              pass ? "pass" : "FAIL");
  if (!pass) {
    ++targets_missed_;
    expect(false, "target " + name + " missed");
  }
}

void Bench::note(const std::string& text) { std::printf("note: %s\n", text.c_str()); }

bool Bench::finish() {
  if (!stop_on_assert_ && dut->errored()) expect(false, "an assertion failed during the case");
  std::printf("cycles %llu, events %zu, IQ beats %zu, round beats %zu and %zu, records %zu and "
              "%zu, longest APB access %llu\n",
              static_cast<unsigned long long>(cycle_), events.size(), iq_source.taken.size(),
              sinks[0].taken.size(), sinks[1].taken.size(), records[0].taken.size(),
              records[1].taken.size(), static_cast<unsigned long long>(apb.longest_wait));
  return errors.empty();
}

}  // namespace rfs_top

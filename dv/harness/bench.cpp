#include "bench.h"

#include <cstdio>

namespace top {

std::map<std::string, TestBody>& test_registry() {
  static std::map<std::string, TestBody> registry;
  return registry;
}

// bench

Bench::Bench(const Case& c)
    : test(c), rng(c.seed), board(model, monitor), source(rng), sink(rng) {
  g_monitor = &monitor;
  g_cycle = 0;
  dut = make_dut(c.plusargs, c.seed);
  watchdog_limit = c.integer("watchdog", 100000);
  cycle_limit = c.integer("max_cycles", 50000000);
  board.trace = c.integer("trace", 0) != 0;
  reset(8);
}

Bench::~Bench() {
  if (dut) dut->finish();
  g_monitor = nullptr;
}

void Bench::fail(const std::string& text) {
  std::string line = "cycle " + std::to_string(cycle_) + ": " + text;
  if (board.errors.size() < 20) std::printf("error: %s\n", line.c_str());
  board.errors.push_back(line);
}

void Bench::step() {
  g_cycle = cycle_;
  in_reset = reset_left_ > 0;
  pins.rst_n = !in_reset;
  source.drive(pins, cycle_);
  sink.drive(pins);
  apb.drive(pins);
  dut->settle(pins);

  // reset and handshake rules at the ports
  if (in_reset && !power_up_ && (pins.s_tready || pins.m_tvalid || pins.pready)) {
    fail(std::string("while rst_n is low (") + std::to_string(reset_low_) + " cycles so far):" +
         (pins.s_tready ? " s_axis_tready" : "") + (pins.m_tvalid ? " m_axis_tvalid" : "") +
         (pins.pready ? " pready" : "") + " high");
  }
  if (!in_reset && prev_m_hold_) {
    if (!pins.m_tvalid || pins.m_tdata != prev_m_data_ || pins.m_tlast != prev_m_last_) {
      fail("record changed or withdrawn before m_axis_tready");
    }
  }
  if (!in_reset && pins.psel && pins.penable && !pins.pready) fail("pready low in an access phase");
  bool m_fire = !in_reset && pins.m_tvalid && pins.m_tready;
  prev_m_hold_ = !in_reset && pins.m_tvalid && !pins.m_tready;
  prev_m_data_ = pins.m_tdata;
  prev_m_last_ = pins.m_tlast;

  dut->clock();
  if (dut->errored()) throw Failure("the simulation stopped on an assertion or $error");

  if (in_reset) {
    ++reset_low_;
    if (--reset_left_ == 0) power_up_ = false;
    ++cycle_;
    return;
  }

  // a register write in the cycle of an opening waits for the next one, so openings go first
  while (!monitor.opens.empty()) {
    board.on_open(monitor.opens.front());
    monitor.opens.pop_front();
  }
  ApbMaster::Access access;
  uint32_t rdata = 0;
  bool error = false;
  bool apb_done = apb.completed(pins, cycle_, &access, &rdata, &error);
  if (apb_done) {
    board.on_apb(access.write, access.addr, access.data, access.strb, rdata, error, cycle_);
  }
  sar::Beat beat;
  if (source.taken(pins, cycle_, &beat)) board.on_beat(beat, cycle_);
  if (m_fire) {
    board.on_record(pins.m_tdata, pins.m_tlast, cycle_);
    ++records_taken;
    last_record_cycle = cycle_;
    record_cycles_idle = 0;
  }
  board.end_cycle(cycle_);
  if (!monitor.errors.empty()) {
    for (const auto& text : monitor.errors) fail("monitor: " + text);
    monitor.errors.clear();
  }

  // watchdog
  if (!m_fire) {
    if (model.pending_records() > 0 && !sink.stalled()) {
      ++record_cycles_idle;
    } else {
      record_cycles_idle = 0;
    }
  }
  if (record_cycles_idle > watchdog_limit) {
    throw Failure("watchdog: no record for " + std::to_string(watchdog_limit) + " cycles with " +
                  std::to_string(model.pending_records()) + " expected");
  }
  if (cycle_ > cycle_limit) {
    throw Failure("cycle limit " + std::to_string(cycle_limit) + " reached");
  }
  ++cycle_;
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

void Bench::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start > limit) {
      throw Failure("timed out after " + std::to_string(limit) + " cycles waiting for " + what);
    }
    step();
  }
}

void Bench::reset(int cycles) {
  reset_left_ = cycles;
  reset_low_ = 0;
  apb.abandon();
  prev_m_hold_ = false;
  board.reset(cycle_);
  record_cycles_idle = 0;
  while (reset_left_ > 0) step();
}

uint32_t Bench::read(uint32_t addr, bool* error) {
  bool done = false;
  uint32_t value = 0;
  bool slverr = false;
  ApbMaster::Access access;
  access.addr = addr;
  access.done = [&](uint32_t rdata, bool err, uint64_t) {
    value = rdata;
    slverr = err;
    done = true;
  };
  apb.push(access);
  run_until([&] { return done; }, 1000, "APB read of " + std::to_string(addr));
  if (error) *error = slverr;
  return value;
}

void Bench::write(uint32_t addr, uint32_t data, uint32_t strb, bool* error) {
  bool done = false;
  bool slverr = false;
  ApbMaster::Access access;
  access.write = true;
  access.addr = addr;
  access.data = data;
  access.strb = strb;
  access.done = [&](uint32_t, bool err, uint64_t) {
    slverr = err;
    done = true;
  };
  apb.push(access);
  run_until([&] { return done; }, 1000, "APB write of " + std::to_string(addr));
  if (error) *error = slverr;
}

void Bench::expect_read(uint32_t addr, uint32_t value, const std::string& what) {
  uint32_t seen = read(addr);
  if (seen != value) {
    char text[160];
    std::snprintf(text, sizeof text, "%s: register 0x%03x reads 0x%08x, expected 0x%08x",
                  what.c_str(), addr, seen, value);
    fail(text);
  }
}

void Bench::check_registers(const std::string& when) {
  if (!test.integer("registers", 1)) return;
  run(16);
  for (uint32_t addr = kRegId; addr < kRegEnd; addr += 4) {
    if (addr == kRegStatus) continue;
    uint32_t value = 0;
    if (board.expected_read(addr, &value)) expect_read(addr, value, when);
  }
  if (!model.run_open()) expect_read(kRegStatus, board.expected_status_idle(), when + ", STATUS");
}

void Bench::traffic_from_params() {
  source.set_period(test.integer("gap", 0), cycle_);
  source.set_gaps(test.real("vgap", 0.0), static_cast<int>(test.integer("vgap_len", 8)));
  sink.set_ready_chance(test.real("ready", 1.0));
  sink.set_stalls(test.real("stall", 0.0), static_cast<int>(test.integer("stall_len", 2000)));
  if (test.has("budget")) write(kRegBudget, static_cast<uint32_t>(test.integer("budget", 7000)));
  if (test.has("weights")) write(kRegWeights, static_cast<uint32_t>(test.integer("weights", 0)));
  if (test.has("hist_shift")) {
    write(kRegCtrl, static_cast<uint32_t>(test.integer("hist_shift", 0)) << 8);
  }
}

bool Bench::quiet() const {
  return source.idle() && apb.idle() && model.pending_records() == 0 && !pins.m_tvalid;
}

void Bench::drain(uint64_t limit) {
  sink.hold(false);
  sink.stall_for(0);
  if (limit == 0) limit = cycle_limit;
  run_until([&] { return quiet(); }, limit, "the last record");
  run(64);
  if (!quiet()) fail("a record or beat was left after draining");
}

void Bench::figure(const std::string& name, const std::string& measured, const std::string& target,
                   bool pass) {
  std::printf("figure: %s %s %s %s\n", name.c_str(), measured.c_str(), target.c_str(),
              pass ? "PASS" : "MISS");
  if (!pass) ++figures_missed_;
}

bool Bench::finish() {
  board.finish();
  if (figures_missed_) fail(std::to_string(figures_missed_) + " figures missed their targets");
  std::printf("cycles %llu, beats %llu (longest tvalid wait %llu), records %llu (%llu failed), "
              "windows checked %llu, correction edges %llu\n",
              static_cast<unsigned long long>(cycle_),
              static_cast<unsigned long long>(board.beats),
              static_cast<unsigned long long>(source.max_wait),
              static_cast<unsigned long long>(board.records),
              static_cast<unsigned long long>(board.failed_records),
              static_cast<unsigned long long>(board.windows_checked),
              static_cast<unsigned long long>(board.edges_checked));
  return board.errors.empty();
}

}  // namespace top

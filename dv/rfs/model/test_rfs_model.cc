#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "sar_rfs_isa.h"
#include "sar_rfs_map.h"
#include "sar_rfs_model.h"
#include "sar_rfs_progen.h"

using namespace rfs;
using namespace rfs::regs;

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

template <typename T>
void expect_eq(T seen, T expected, const std::string& name) {
  expect(seen == expected, name,
         "seen " + std::to_string(uint64_t(seen)) + ", expected " + std::to_string(uint64_t(expected)));
}

struct Seen {
  uint64_t cycle;
  int port;
  uint32_t mask;
  uint8_t code;
};

struct Round {
  uint64_t cycle;
  uint32_t words[4];
  bool bit(int check) const { return (words[check / 32] >> (check % 32)) & 1u; }
  bool final_round() const { return (words[2] >> 20) & 1u; }
};

struct Apb {
  bool error;
  uint32_t data;
  uint32_t mask;
  uint64_t cycle;
  int waits;
};

struct Record {
  int type;
  uint32_t words[8];
};

uint64_t iq_beat(int qubit, int16_t i, int16_t q = 0) {
  return uint64_t(uint16_t(qubit)) | uint64_t(uint16_t(i)) << 32 | uint64_t(uint16_t(q)) << 48;
}

class Bench {
 public:
  Model model;
  std::vector<Seen> events;
  std::vector<Round> rounds[2];
  std::vector<Outputs> trace;
  std::vector<int> states;
  std::map<uint64_t, uint64_t> iq;
  std::multimap<uint64_t, Record> records;
  bool syn_ready[2] = {true, true};
  bool trig = false;
  uint32_t ctrl = 0;

  Bench() { reset(); }

  uint64_t now() const { return model.cycle(); }

  Outputs tick(Inputs in) {
    in.rst_n = true;
    uint64_t cycle = now();
    auto beat = iq.find(cycle);
    if (beat != iq.end()) {
      in.iq_valid = true;
      in.iq_data = beat->second;
    }
    auto range = records.equal_range(cycle);
    for (auto it = range.first; it != range.second; ++it) {
      in.rec_valid[it->second.type] = true;
      for (int k = 0; k < 8; ++k) in.rec_data[it->second.type][k] = it->second.words[k];
    }
    in.syn_ready[0] = syn_ready[0];
    in.syn_ready[1] = syn_ready[1];
    in.trig_in = trig;
    states.resize(cycle + 1);
    states[cycle] = model.state();
    Outputs out = model.step(in);
    trace.resize(cycle + 1);
    trace[cycle] = out;
    for (int port = 0; port < 16; ++port) {
      if ((out.ev_valid >> port) & 1) events.push_back({cycle, port, out.ev_mask[port], out.ev_code[port]});
    }
    for (int type = 0; type < 2; ++type) {
      if (!out.syn_valid[type] || !in.syn_ready[type]) continue;
      Round round{cycle, {}};
      for (int k = 0; k < 4; ++k) round.words[k] = out.syn_data[type][k];
      rounds[type].push_back(round);
    }
    return out;
  }

  void idle(int cycles = 1) {
    for (int i = 0; i < cycles; ++i) tick(Inputs());
  }

  void run_until(uint64_t cycle) {
    while (now() < cycle) idle();
  }

  void reset() {
    Inputs in;
    in.rst_n = false;
    for (int i = 0; i < 3; ++i) model.step(in);
  }

  Apb access(uint16_t address, bool write, uint32_t data, uint8_t strobes) {
    Inputs in;
    in.psel = true;
    in.pwrite = write;
    in.paddr = address;
    in.pwdata = data;
    in.pstrb = write ? strobes : 0;
    tick(in);
    in.penable = true;
    Apb result{false, 0, 0, 0, 0};
    for (int waits = 0; waits < 8; ++waits) {
      result.cycle = now();
      Outputs out = tick(in);
      if (!out.pready) {
        ++result.waits;
        continue;
      }
      result.error = out.pslverr;
      result.data = out.prdata;
      result.mask = out.prdata_mask;
      return result;
    }
    result.error = true;
    return result;
  }

  Apb write(uint16_t address, uint32_t data, uint8_t strobes = 0xF) {
    return access(address, true, data, strobes);
  }

  Apb read(uint16_t address) { return access(address, false, 0, 0); }

  void load(const std::vector<uint64_t>& program, int base = 0) {
    for (size_t a = 0; a < program.size(); ++a) {
      write(uint16_t(kRegProgram + 8 * (base + a)), uint32_t(program[a]));
      write(uint16_t(kRegProgram + 8 * (base + a) + 4), uint32_t(program[a] >> 32));
    }
  }

  void discriminator(int qubit, int16_t weight_i, int16_t weight_q, int32_t threshold) {
    write(uint16_t(kRegTable + 8 * qubit), uint32_t(uint16_t(weight_i)) | uint32_t(uint16_t(weight_q)) << 16);
    write(uint16_t(kRegTable + 8 * qubit + 4), uint32_t(threshold));
  }

  void readout(bool enable) {
    ctrl = enable ? (ctrl | kCtrlReadoutEn) : (ctrl & ~kCtrlReadoutEn);
    write(kRegCtrl, ctrl);
  }

  // returns the start cycle s, the access cycle of the CTRL write
  uint64_t start() { return write(kRegCtrl, ctrl | kCtrlStart).cycle; }

  std::vector<Seen> on_port(int port) const {
    std::vector<Seen> seen;
    for (const Seen& event : events) {
      if (event.port == port) seen.push_back(event);
    }
    return seen;
  }

  // the first cycle from which the core is stopped, from a cycle on
  uint64_t stopped_from(uint64_t from) const {
    for (uint64_t c = from; c < states.size(); ++c) {
      if (states[c] == 0) return c;
    }
    return 0;
  }
};

std::string cycles_of(const std::vector<Seen>& seen, uint64_t base) {
  std::string text = "{";
  for (size_t i = 0; i < seen.size(); ++i) {
    text += (i ? " s+" : "s+") + std::to_string(int64_t(seen[i].cycle - base));
  }
  return text + "}";
}

void expect_events(const Bench& bench, int port, uint64_t base, const std::vector<uint64_t>& offsets,
                   const std::string& name) {
  std::vector<Seen> seen = bench.on_port(port);
  bool ok = seen.size() == offsets.size();
  for (size_t i = 0; ok && i < offsets.size(); ++i) ok = seen[i].cycle == base + offsets[i];
  std::string wanted = "{";
  for (size_t i = 0; i < offsets.size(); ++i) wanted += (i ? " s+" : "s+") + std::to_string(offsets[i]);
  expect(ok, name, "seen " + cycles_of(seen, base) + ", expected " + wanted + "}");
}

using namespace rfs::isa;

// straight line and drain

void test_straight_line() {
  Bench bench;
  bench.load({event(0, 0x11, 0x22, 10), event(1, 0xABCD0123, 0x7F, 0), event(0, 0x1, 0x3, 5), halt()});
  bench.write(kRegIrqEnable, 1);
  uint64_t s = bench.start();
  bench.run_until(s + 40);

  expect_events(bench, 0, s, {11, 16}, "straight line, port 0 cycles");
  expect_events(bench, 1, s, {11}, "straight line, port 1 cycle");
  std::vector<Seen> port1 = bench.on_port(1);
  expect(!port1.empty() && port1[0].mask == 0xABCD0123 && port1[0].code == 0x7F,
         "straight line, port 1 mask and code");
  std::vector<Seen> port0 = bench.on_port(0);
  expect(port0.size() == 2 && port0[0].mask == 0x11 && port0[0].code == 0x22,
         "straight line, port 0 mask and code");
  expect_eq(bench.events.size(), size_t(3), "straight line, no other event");

  // HALT issues in s+5 at timer 4, the last event is on its port in s+16
  expect_eq(bench.states[s + 5], 1, "drain, running at the HALT");
  expect_eq(bench.states[s + 6], 2, "drain, draining after the HALT");
  expect_eq(bench.states[s + 16], 2, "drain, draining at the last event");
  expect_eq(bench.states[s + 17], 0, "drain, stopped the cycle after the last event");
  expect_eq(bench.model.halt_time(), uint64_t(4), "drain, HALT_TIME");
  expect_eq(bench.model.cause(), 1, "drain, cause halt");
  expect_eq(bench.model.pc(), uint32_t(3), "drain, PC of the HALT");
  expect_eq(bench.model.counter(kCntEvents), uint32_t(3), "drain, CNT_EVENTS");

  // DONE is set by cycle d = s+17 and reads 1 from s+18; irq follows one cycle later
  expect(!bench.trace[s + 18].irq && bench.trace[s + 19].irq, "drain, irq two cycles after the drain end");
  Apb status = bench.read(kRegStatus);
  expect_eq(status.data, uint32_t(0x00030110), "drain, STATUS after the drain");
  expect_eq(status.mask, 0xFFFFFFFFu, "drain, STATUS fully defined while stopped");
  expect_eq(bench.read(kRegIrqStatus).data, 1u, "drain, IRQ_STATUS.DONE");
  expect_eq(bench.read(kRegHaltTimeLo).data, 4u, "drain, HALT_TIME_LO read");
}

void test_halt_without_drain() {
  Bench bench;
  bench.load({halt(7)});
  uint64_t s = bench.start();
  bench.run_until(s + 10);
  expect_eq(bench.states[s + 2], 1, "empty drain, running at the HALT");
  expect_eq(bench.states[s + 3], 0, "empty drain, stopped at h + 1");
  expect_eq(bench.model.halt_time(), uint64_t(1), "empty drain, HALT_TIME");
}

// branches, bubbles and asap

void test_branches() {
  Bench bench;
  bench.load({set(1, 0), branch(kAlways, 0, false, true, 5), event(2, 1, 1, 100), halt(), halt(),
              event(3, 1, 1, 0), branch(kRegister, 1, true, true, 9), event(4, 1, 1, 0), halt(), halt()});
  uint64_t s = bench.start();
  bench.run_until(s + 30);
  // SET s+2, taken BRANCH s+3, bubbles s+4 and s+5, EVENT s+6 at timer 5 takes time 9
  expect_events(bench, 3, s, {10}, "taken branch, two bubbles then asap event");
  expect_events(bench, 2, s, {}, "taken branch, skipped event");
  // not-taken BRANCH s+7, EVENT s+8 at timer 7 takes max(9, 11)
  expect_events(bench, 4, s, {12}, "branch not taken, asap event");
  expect_eq(bench.model.pc(), uint32_t(8), "branch not taken, HALT of the fall-through path");
  expect_eq(bench.model.halt_time(), uint64_t(8), "branch not taken, HALT_TIME");
}

void test_loop() {
  Bench bench;
  bench.load({set(2, 3), event(5, 0x5, 0x9, 10), loop(2, 1), halt()});
  uint64_t s = bench.start();
  bench.run_until(s + 40);
  // EVENTs issue in s+3, s+7 and s+11 at timers 2, 6 and 10
  expect_events(bench, 5, s, {11, 21, 31}, "loop, three events");
  expect_eq(bench.model.halt_time(), uint64_t(12), "loop, HALT_TIME after the last LOOP");
  expect_eq(bench.stopped_from(s + 2), s + 32, "loop, drain end");
}

void test_wait_and_address() {
  Bench bench;
  std::vector<uint64_t> program(8, 0);
  program[0] = branch(kAlways, 0, false, false, 4094);
  bench.load(program);
  bench.load({wait(1000), event(6, 1, 1, 3)}, 4094);
  uint64_t s = bench.start();
  bench.run_until(s + 1020);
  // BRANCH s+2, WAIT s+5, EVENT s+6 with time 1003, address halt in s+7 at timer 6
  expect_events(bench, 6, s, {}, "address halt, the event is flushed");
  expect_eq(bench.model.cause(), 6, "address halt, cause");
  expect_eq(bench.model.pc(), uint32_t(4096), "address halt, PC");
  expect_eq(bench.model.halt_time(), uint64_t(6), "address halt, HALT_TIME");
  expect_eq(bench.states[s + 8], 0, "address halt, stopped at h + 1");
}

// late events and flush

void test_late() {
  Bench bench;
  bench.load({event(0, 1, 1, 10), event(2, 1, 1, 1), set(0, 2), loop(0, 3), set(1, 0), set(1, 0),
              event(3, 1, 1, 0), halt()});
  bench.write(kRegIrqEnable, 2);
  uint64_t s = bench.start();
  bench.run_until(s + 30);
  // LOOP s+5 and s+8, SETs s+9 and s+10, EVENT s+11 at timer 10 with time 11
  uint64_t h = s + 11;
  expect_eq(bench.model.cause(), 2, "late, cause");
  expect_eq(bench.model.pc(), uint32_t(6), "late, PC");
  expect_eq(bench.model.halt_time(), uint64_t(10), "late, HALT_TIME");
  expect_events(bench, 0, s, {11}, "late, the event at timer(h) leaves");
  expect_events(bench, 2, s, {}, "late, the later event is flushed");
  expect_eq(bench.states[h], 1, "late, running in h");
  expect_eq(bench.states[h + 1], 0, "late, stopped in h + 1");
  expect_eq(bench.model.counter(kCntLate), uint32_t(1), "late, CNT_LATE");
  expect(!bench.trace[h + 1].irq && bench.trace[h + 2].irq, "late, irq from the ERROR bit");
  expect_eq(bench.read(kRegIrqStatus).data, 2u, "late, IRQ_STATUS.ERROR only");
}

void test_same_time() {
  Bench bench;
  bench.load({event(7, 1, 1, 20), event(8, 1, 1, 0), event(7, 1, 1, 0), halt()});
  uint64_t s = bench.start();
  bench.run_until(s + 30);
  expect_eq(bench.model.cause(), 2, "same time on one port, cause late");
  expect_eq(bench.model.pc(), uint32_t(2), "same time on one port, PC");
  expect_events(bench, 7, s, {}, "same time on one port, flushed");
  expect_events(bench, 8, s, {}, "same time on another port, flushed");
}

// stalls

void test_horizon() {
  Bench bench;
  bench.load({wait(20000), event(6, 1, 1, 0), halt()});
  uint64_t s = bench.start();
  bench.run_until(s + 20010);
  // the EVENT issues once 20000 - timer <= 16384, at timer 3616 in s+3617
  expect_events(bench, 6, s, {20001}, "horizon, event cycle");
  expect_eq(bench.model.halt_time(), uint64_t(3617), "horizon, HALT after the stalled EVENT");
  expect_eq(bench.stopped_from(s + 2), s + 20002, "horizon, drain end");
}

void test_port_full() {
  Bench bench;
  std::vector<uint64_t> program;
  for (int i = 0; i < 9; ++i) program.push_back(event(7, uint32_t(i), uint8_t(i), 10));
  program.push_back(halt());
  bench.load(program);
  uint64_t s = bench.start();
  bench.run_until(s + 100);
  // eight held in s+10, the first is on its port in s+11 and the ninth issues then
  expect_events(bench, 7, s, {11, 21, 31, 41, 51, 61, 71, 81, 91}, "port full, event cycles");
  expect_eq(bench.model.halt_time(), uint64_t(11), "port full, HALT after the stall");
}

void test_pending_full() {
  Bench bench;
  bench.load({round(true, false, false, false, 20), round(true, false, false, false, 1),
              round(true, false, false, false, 1), round(true, false, false, false, 1),
              round(true, false, false, false, 10), halt()});
  uint64_t s = bench.start();
  bench.run_until(s + 60);
  // four pending from s+6, the first closes at timer 20 in s+21 and is pending in that cycle,
  // so the fifth issues in s+22 with time 33
  expect_eq(bench.model.halt_time(), uint64_t(22), "pending full, HALT after the stalled ROUND");
  std::vector<uint64_t> seen;
  for (const Round& round : bench.rounds[0]) seen.push_back(round.cycle - s);
  std::string detail;
  for (uint64_t cycle : seen) detail += " s+" + std::to_string(cycle);
  expect(seen == std::vector<uint64_t>({22, 23, 24, 25, 35}), "pending full, one close per cycle", detail);
  expect_eq(bench.model.counter(kCntMissing), uint32_t(5 * 84), "pending full, CNT_MISSING");
  expect_eq(bench.stopped_from(s + 2), s + 36, "pending full, drain end after the last close");
}

// measurement waits

void measure(bool one, uint64_t* s, uint64_t* t, Bench& bench) {
  bench.discriminator(5, 1, 0, 0);
  bench.readout(true);
  bench.load({branch(kQubit, 5, false, true, 3), event(8, 0x8, 0x8, 0), halt(), event(9, 0x9, 0x5A, 0),
              halt()});
  *s = bench.start();
  *t = *s + 20;
  bench.iq[*t] = iq_beat(5, one ? 100 : -5);
  bench.run_until(*s + 40);
}

void test_measure() {
  Bench bench;
  uint64_t s = 0;
  uint64_t t = 0;
  measure(true, &s, &t, bench);
  expect_events(bench, 9, t, {13}, "qubit wait, taken asap event at t + 6 + 3 + 4");
  expect_events(bench, 8, t, {}, "qubit wait, fall-through event skipped");
  expect_eq(bench.model.counter(kCntIq), uint32_t(1), "qubit wait, CNT_IQ");

  Bench other;
  measure(false, &s, &t, other);
  expect_events(other, 8, t, {11}, "qubit wait, not-taken asap event at t + 6 + 1 + 4");
  expect_events(other, 9, t, {}, "qubit wait, taken-path event skipped");
}

void test_timeout() {
  Bench bench;
  bench.load({branch(kQubit, 9, false, false, 0), halt()});
  bench.write(kRegTimeout, 30);
  uint64_t s = bench.start();
  bench.run_until(s + 50);
  // E = s+2, halt in E + 30 at timer 31
  expect_eq(bench.model.cause(), 3, "timeout, cause");
  expect_eq(bench.model.halt_time(), uint64_t(31), "timeout, HALT_TIME");
  expect_eq(bench.stopped_from(s + 2), s + 33, "timeout, stopped at h + 1");
}

void test_consume() {
  Bench bench;
  bench.discriminator(7, 1, 0, 0);
  bench.readout(true);
  bench.load({branch(kQubit, 7, false, false, 3), halt(), halt(), branch(kQubit, 7, false, false, 6), halt(),
              halt(), halt()});
  uint64_t s = bench.start();
  // first result visible in s+10; a second result lands at the edge that ends the consume cycle
  bench.iq[s + 4] = iq_beat(7, 10);
  bench.iq[s + 5] = iq_beat(7, -10);
  bench.run_until(s + 40);
  // the consume in s+10 read the old bit 1, the qubit is fresh again with bit 0 in s+11
  // the second BRANCH issues at E = s+13, not taken, HALT at s+14
  expect_eq(bench.model.cause(), 1, "consume, halts by HALT");
  expect_eq(bench.model.pc(), uint32_t(4), "consume, second wait sees the new bit");
  expect_eq(bench.model.halt_time(), uint64_t(13), "consume, second wait ends at once");
}

// rounds

std::vector<bool> check_pattern(int seed) {
  std::vector<bool> bits(84);
  for (int c = 0; c < 84; ++c) bits[c] = ((c * 7 + seed) % 3) == 0;
  return bits;
}

void table_unit(Bench& bench, int first, int count) {
  for (int q = first; q < first + count; ++q) bench.discriminator(q, 1, 0, 0);
}

void test_round_complete() {
  Bench bench;
  table_unit(bench, 169, 84);
  bench.readout(true);
  bench.load({round(true, false, false, false, 1000), round(true, false, false, false, 500), halt()});
  bench.syn_ready[0] = false;
  uint64_t s = bench.start();
  std::vector<bool> first = check_pattern(1);
  std::vector<bool> second = check_pattern(2);
  for (int c = 0; c < 84; ++c) bench.iq[s + 10 + c] = iq_beat(169 + c, first[c] ? 50 : -50);
  for (int c = 0; c < 10; ++c) bench.iq[s + 200 + c] = iq_beat(169 + c, second[c] ? 50 : -50);
  bench.run_until(s + 1200);
  expect(!bench.trace[s + 99].syn_valid[0] && bench.trace[s + 100].syn_valid[0],
         "round completion, valid at the last beat + 7");
  expect_eq(bench.model.counter(kCntMissing), uint32_t(0), "round completion, nothing missing");
  bench.syn_ready[0] = true;
  bench.run_until(s + 1510);
  bench.syn_ready[0] = false;
  bench.run_until(s + 1520);

  // the deadline of the second ROUND is timer 1500, cycle s+1501
  expect(bench.rounds[0].size() == 2, "round deadline, two beats taken");
  if (bench.rounds[0].size() == 2) {
    const Round& a = bench.rounds[0][0];
    const Round& b = bench.rounds[0][1];
    bool bits_a = true;
    bool bits_b = true;
    for (int c = 0; c < 84; ++c) {
      bits_a = bits_a && a.bit(c) == first[c];
      bits_b = bits_b && b.bit(c) == (c < 10 ? second[c] : first[c]);
    }
    expect(bits_a, "round completion, bits");
    expect_eq(a.words[3], 0u, "round completion, index 0");
    expect(bits_b, "round deadline, received bits and the previous round");
    expect_eq(b.words[3], 1u, "round deadline, index 1");
    expect_eq(b.cycle, s + 1502, "round deadline, valid the cycle after the deadline");
  }
  expect_eq(bench.model.counter(kCntMissing), uint32_t(74), "round deadline, CNT_MISSING");
  expect_eq(bench.model.counter(kCntRoundsX), uint32_t(2), "round deadline, CNT_ROUNDS_X");
  expect_eq(bench.read(kRegSentX).data, 2u, "rounds, SENT_X");
  expect_eq(bench.stopped_from(s + 2), s + 1503, "rounds, drain end after the last close");
  expect_eq(bench.read(kRegIrqStatus).data, uint32_t(1u << 5 | 1u << 0), "rounds, MISSING and DONE");
}

void test_round_from_data() {
  Bench bench;
  table_unit(bench, 0, 169);
  bench.readout(true);
  bench.load({round(true, true, true, true, 2000), halt()});
  uint64_t s = bench.start();
  // data qubits 0 and 72 read 1: X-type checks 0, 33 and 39, and through the turn Z-type 72, 32, 38
  for (int q = 0; q < 169; ++q) bench.iq[s + 10 + q] = iq_beat(q, q == 0 || q == 72 ? 7 : -7);
  bench.run_until(s + 200);
  uint64_t last = s + 10 + 168;
  expect(bench.rounds[0].size() == 1 && bench.rounds[1].size() == 1, "round from data, one beat per type");
  if (bench.rounds[0].size() == 1 && bench.rounds[1].size() == 1) {
    const Round& x = bench.rounds[0][0];
    const Round& z = bench.rounds[1][0];
    bool only_x = true;
    bool only_z = true;
    for (int c = 0; c < 84; ++c) {
      only_x = only_x && x.bit(c) == (c == 0 || c == 33 || c == 39);
      only_z = only_z && z.bit(c) == (c == 72 || c == 32 || c == 38);
    }
    expect(only_x, "round from data, X-type checks");
    expect(only_z, "round from data, Z-type checks through the turn");
    expect(x.final_round() && z.final_round(), "round from data, final flags");
    expect_eq(x.cycle, last + 7, "round from data, valid at the last beat + 7");
  }
  expect_eq(bench.model.counter(kCntMissing), uint32_t(0), "round from data, nothing missing");
}

void test_duplicate_and_drop() {
  Bench bench;
  table_unit(bench, 169, 2);
  bench.iq[bench.now() + 3] = iq_beat(169, 1);
  bench.idle(10);
  expect_eq(bench.model.counter(kCntIqDrop), uint32_t(1), "drop, beat with readout disabled");
  bench.readout(true);
  uint64_t t = bench.now() + 2;
  bench.iq[t] = iq_beat(169, 1);
  bench.iq[t + 1] = iq_beat(169, -1);
  bench.iq[t + 2] = iq_beat(400, 1);
  bench.run_until(t + 5);
  expect_eq(bench.model.counter(kCntDuplicate), uint32_t(0), "duplicate, not yet counted in t + 5");
  bench.idle();
  expect_eq(bench.model.counter(kCntDuplicate), uint32_t(0), "duplicate, first result not counted");
  bench.idle();
  expect_eq(bench.model.counter(kCntDuplicate), uint32_t(0), "duplicate, one cycle to the counter");
  bench.idle();
  expect_eq(bench.model.counter(kCntDuplicate), uint32_t(1), "duplicate, counted at the second result");
  expect_eq(bench.model.counter(kCntIqDrop), uint32_t(2), "drop, qubit past the last");
  expect_eq(bench.model.counter(kCntIq), uint32_t(2), "drop, discriminated beats");
}

void test_overrun() {
  Bench bench;
  bench.syn_ready[0] = false;
  std::vector<uint64_t> program = {set(0, 17), round(true, false, false, false, 6), loop(0, 1),
                                   sync(true, false), halt()};
  bench.load(program);
  bench.write(kRegTimeout, 100);
  uint64_t s = bench.start();
  bench.run_until(s + 200);
  expect_eq(bench.model.counter(kCntOverrun), uint32_t(1), "overrun, the seventeenth round");
  expect_eq(bench.read(kRegSentX).data, 16u, "overrun, rounds sent");
  expect(bench.model.frame_invalid(), "overrun, frame-invalid");
  expect_eq(bench.model.cause(), 4, "overrun, frame wait halts with cause frame");
  bench.syn_ready[0] = true;
  bench.idle(20);
  expect_eq(bench.rounds[0].size(), size_t(16), "overrun, sixteen beats held");
  if (bench.rounds[0].size() == 16) expect_eq(bench.rounds[0][15].words[3], 15u, "overrun, last held index");
}

// frame

Record record(int type, std::vector<int> flips, int rounds, bool fail = false) {
  Record rec{type, {}};
  for (int q : flips) rec.words[q / 32] |= 1u << (q % 32);
  rec.words[6] |= uint32_t(rounds) << 20;
  if (fail) rec.words[5] |= 1u << 10;
  return rec;
}

void test_frame_current() {
  Bench bench;
  bench.load({round(true, false, false, false, 20), set(0, 10), loop(0, 2), sync(true, true),
              event(10, 1, 1, 0), halt()});
  uint64_t s = bench.start();
  uint64_t r = s + 50;
  bench.records.insert({r, record(0, {13 + 2}, 1)});
  bench.records.insert({r, record(1, {3}, 0)});
  bench.run_until(s + 70);
  // SYNC issues in r + 2, the EVENT in r + 3 at timer 52 takes time 56
  expect_events(bench, 10, r, {7}, "frame current, SYNC asap event at r + 2 + 1 + 4");
  expect(bench.model.frame_bit(1, 15), "frame, X-type record into the Z frame");
  expect(bench.model.frame_bit(0, 51), "frame, Z-type record into the X frame through the turn");
  expect_eq(bench.read(kRegFrameX + 4).data, 1u << 19, "frame, X frame read-back");
  expect_eq(bench.read(kRegFrameZ).data, 1u << 15, "frame, Z frame read-back");
  expect_eq(bench.read(kRegCoveredX).data, 1u, "frame, COVERED_X");
  expect_eq(bench.model.counter(kCntRecordsX), uint32_t(1), "frame, CNT_RECORDS_X");
  expect_eq(bench.model.counter(kCntRecordsZ), uint32_t(1), "frame, CNT_RECORDS_Z");
}

void test_frame_clear() {
  Bench bench;
  bench.records.insert({bench.now() + 2, record(0, {1}, 3, true)});
  bench.idle(5);
  expect(bench.model.frame_invalid(), "frame clear, failed record sets frame-invalid");
  expect(!bench.model.frame_current(), "frame clear, covered above sent");
  bench.load({frame_clear(), sync(true, true), event(11, 1, 1, 0), halt()});
  uint64_t s = bench.start();
  bench.run_until(s + 20);
  // clear in s+2, current from s+4, SYNC s+4, EVENT s+5 at timer 4 takes time 8
  expect_events(bench, 11, s, {9}, "frame clear, SYNC waits for the frame then the event");
  expect(!bench.model.frame_invalid(), "frame clear, frame-invalid cleared");
  expect(!bench.model.frame_bit(1, 1), "frame clear, frame zeroed");
  expect_eq(bench.model.counter(kCntFailed), uint32_t(1), "frame clear, CNT_FAILED");

  // frame halt on a frame wait while invalid, and the APB clear
  bench.records.insert({bench.now() + 1, record(1, {}, 0, true)});
  bench.idle(3);
  bench.write(kRegGroup, 0x3, 0xF);
  bench.load({branch(kGroup, 0, false, false, 0, kFrameX), halt()});
  s = bench.start();
  bench.run_until(s + 10);
  expect_eq(bench.model.cause(), 4, "frame halt, cause");
  expect_eq(bench.model.halt_time(), uint64_t(1), "frame halt, at the first wait cycle");
  Apb clear = bench.write(kRegCtrl, kCtrlFrameClear);
  expect(!clear.error, "frame clear over APB");
  bench.idle();
  expect(!bench.model.frame_invalid(), "frame clear over APB, frame-invalid cleared");
  expect(bench.model.frame_current(), "frame clear over APB, current two cycles after");
}

// APB

void test_apb() {
  Bench bench;
  Apb id = bench.read(0x0000);
  expect(!id.error && id.data == 0x52465331u && id.waits == 0, "apb, ID");
  bench.load({event(1, 1, 1, 10), event(1, 1, 1, 10), halt()});
  uint64_t s = bench.start();
  Apb busy = bench.write(kRegProgram, 0);
  expect(busy.error, "apb, program write while running");
  Apb again = bench.write(kRegCtrl, kCtrlStart);
  expect(again.error, "apb, start while running");
  bench.run_until(s + 30);
  Apb count = bench.read(kRegCounters + 4 * kCntEvents);
  expect(!count.error && count.data == 2 && count.waits == 0 && count.mask == 0xFFFFFFFFu,
         "apb, counter read");
  Apb low = bench.read(kRegProgram + 8);
  Apb high = bench.read(kRegProgram + 12);
  expect(!low.error && low.waits == 1 && low.data == uint32_t(event(1, 1, 1, 10)),
         "apb, program read low word");
  expect(!high.error && high.waits == 1 && high.data == uint32_t(event(1, 1, 1, 10) >> 32),
         "apb, program read high word");
  expect(bench.write(kRegStatus, 0).error, "apb, read-only register");
  expect(bench.write(0x0034, 0).error, "apb, unmapped address");
  expect(bench.write(kRegProgram, 0, 0x7).error, "apb, window write with a strobe clear");
  expect(bench.write(kRegCtrl, kCtrlStart | kCtrlStop).error, "apb, start and stop together");
  expect(!bench.write(kRegCtrl, kCtrlStop).error, "apb, stop while stopped");
  bench.readout(true);
  expect(bench.read(kRegTable).error, "apb, table read while readout is enabled");
  expect(bench.read(kRegTable).waits == 1, "apb, table read keeps its wait state");
  bench.write(kRegEntry, 0x1234);
  expect_eq(bench.read(kRegEntry).data, 0x234u, "apb, ENTRY width");
  bench.write(kRegCounters, 0);
  expect_eq(bench.read(kRegCounters).data, 2u, "apb, counters unchanged by a refused write");
  bench.write(kRegCtrl, bench.ctrl | 1u << 6);
  expect_eq(bench.read(kRegCounters).data, 0u, "apb, COUNTER_CLEAR");

  // stop while running
  Bench stop;
  stop.load({wait(100), event(2, 1, 1, 0), halt()});
  uint64_t start = stop.start();
  stop.run_until(start + 10);
  Apb write = stop.write(kRegCtrl, kCtrlStop);
  stop.idle(200);
  expect_eq(stop.model.cause(), 7, "stop, cause");
  expect_eq(stop.model.pc(), uint32_t(2), "stop while draining, PC of the HALT");
  expect_eq(stop.model.halt_time(), write.cycle - start, "stop, HALT_TIME, the cycle after the write");
  expect_events(stop, 2, start, {}, "stop, event flushed");
  Apb status = stop.read(kRegStatus);
  expect_eq(status.data, uint32_t(2u << 16 | 1u << 8 | 7u << 4), "stop, STATUS");
  expect_eq(stop.read(kRegIrqStatus).data, 0u, "stop, no IRQ_STATUS bit");

  // STATUS.PC is free while running
  Bench run;
  run.load({wait(100), event(2, 1, 1, 0), halt()});
  run.start();
  Apb running = run.read(kRegStatus);
  expect(running.mask == 0xE000FFFFu && (running.data & running.mask) == 0x101u, "apb, STATUS while running");

  // stop while running names the instruction that would issue next
  Bench busy_stop;
  busy_stop.load({set(0, 0), branch(kAlways, 0, false, false, 3), halt(), sync(false, false), halt()});
  start = busy_stop.start();
  busy_stop.run_until(start + 8);
  busy_stop.write(kRegCtrl, kCtrlStop);
  busy_stop.idle();
  expect_eq(busy_stop.model.cause(), 7, "stop while running, cause");
  expect_eq(busy_stop.model.pc(), uint32_t(3), "stop while running, PC of the waiting SYNC");
}

void test_trigger_start() {
  Bench bench;
  bench.load({sync(false, true), event(3, 1, 1, 4), halt()});
  bench.write(kRegCtrl, 1u << 2);
  uint64_t c = bench.now();
  bench.trig = true;
  bench.idle();
  bench.trig = false;
  bench.run_until(c + 20);
  // trig_in high in c, armed in c + 1: start s = c + 1
  expect_events(bench, 3, c + 1, {}, "trigger start, SYNC waits for a new trig_in");
  bench.trig = true;
  uint64_t t = bench.now();
  bench.idle();
  bench.trig = false;
  bench.run_until(t + 20);
  // SYNC issues in t + 1, the EVENT in t + 2 at timer t - c takes time t - c + 4
  expect_events(bench, 3, t, {6}, "trigger start and SYNC on trig_in");
}

// runs a generated program with every qubit it reads fed in turn and returns the halt cause
int run_generated(uint64_t seed, const ProgenOptions& options, uint32_t* late, uint64_t* cycles) {
  ProgenResult program = generate_program(seed, options);
  Bench bench;
  std::vector<int> fed = program.qubits;
  for (int g = 0; g < 4; ++g) {
    if (!program.group_used[g]) continue;
    for (int word = 0; word < 11; ++word) {
      uint32_t bits = 0;
      for (int b = 0; b < 32 && 32 * word + b < 337; ++b) {
        if (program.group_masks[g][32 * word + b]) {
          bits |= 1u << b;
          fed.push_back(32 * word + b);
        }
      }
      bench.write(uint16_t(kRegGroup + 0x40 * g + 4 * word), bits);
    }
  }
  bench.load(program.words);
  bench.write(kRegTimeout, 20000);
  bench.readout(true);
  uint64_t s = bench.start();
  uint64_t limit = s + 2000000;
  while (bench.now() < limit) {
    uint64_t c = bench.now();
    if (!fed.empty() && c % 3 == 0) {
      int qubit = fed[(c / 3) % fed.size()];
      bench.iq[c] = iq_beat(qubit, int16_t((c * 2654435761u) >> 16), int16_t(c));
    }
    bench.trig = c % 97 == 0;
    bench.idle();
    if (bench.states[c] != 0 && bench.model.state() == 0) break;
  }
  bench.idle();
  *late = bench.model.counter(kCntLate);
  *cycles = bench.now() - s;
  return bench.model.state() == 0 ? bench.model.cause() : -1;
}

void test_trigger_during_window_read() {
  Bench bench;
  bench.load({halt()});
  bench.write(kRegCtrl, 1u << 2);
  bench.trig = true;
  Apb read = bench.read(kRegProgram + 4);
  bench.trig = false;
  bench.idle(10);
  // trig_in in the setup cycle starts the core in the first access cycle s, the fetch waits for
  // the read and the HALT issues in s + 3 at timer 2
  expect(!read.error && read.waits == 1 && read.data == uint32_t(halt() >> 32),
         "trigger start during a window read, read completes");
  expect_eq(bench.model.halt_time(), uint64_t(2), "trigger start during a window read, first issue in s + 3");
}

void test_progen() {
  ProgenOptions options;
  std::vector<uint64_t> a = random_program(7, options);
  std::vector<uint64_t> b = random_program(7, options);
  std::vector<uint64_t> c = random_program(8, options);
  expect(a == b, "progen, fixed seed gives a fixed program");
  expect(a != c, "progen, seeds differ");
  expect(!a.empty() && (a.back() >> 60) == kHalt, "progen, ends with HALT");

  int halted = 0;
  int runs = 40;
  std::string detail;
  for (int seed = 1; seed <= runs; ++seed) {
    uint32_t late = 0;
    uint64_t cycles = 0;
    int cause = run_generated(uint64_t(seed), options, &late, &cycles);
    if (cause == 1 && late == 0) ++halted;
    else detail += " seed " + std::to_string(seed) + " cause " + std::to_string(cause);
  }
  expect(halted == runs, "progen, legal programs run to their HALT", detail);

  ProgenOptions errors = options;
  errors.late_events = 3;
  errors.length = 400;
  int late_runs = 0;
  for (int seed = 1; seed <= 10; ++seed) {
    uint32_t late = 0;
    uint64_t cycles = 0;
    if (run_generated(uint64_t(seed), errors, &late, &cycles) == 2 && late == 1) ++late_runs;
  }
  expect(late_runs > 0, "progen, late events halt with cause late");

  ProgenOptions illegal = options;
  illegal.illegal = 3;
  illegal.length = 400;
  int illegal_runs = 0;
  for (int seed = 1; seed <= 10; ++seed) {
    uint32_t late = 0;
    uint64_t cycles = 0;
    if (run_generated(uint64_t(seed), illegal, &late, &cycles) == 5) ++illegal_runs;
  }
  expect(illegal_runs > 0, "progen, illegal instructions halt with cause illegal");
}

}  // namespace

int main() {
  test_straight_line();
  test_halt_without_drain();
  test_branches();
  test_loop();
  test_wait_and_address();
  test_late();
  test_same_time();
  test_horizon();
  test_port_full();
  test_pending_full();
  test_measure();
  test_timeout();
  test_consume();
  test_round_complete();
  test_round_from_data();
  test_duplicate_and_drop();
  test_overrun();
  test_frame_current();
  test_frame_clear();
  test_apb();
  test_trigger_start();
  test_trigger_during_window_read();
  test_progen();
  std::printf("rfs model self-test: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

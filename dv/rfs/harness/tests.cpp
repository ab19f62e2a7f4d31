#include <algorithm>
#include <cstdio>

#include "../model/sar_rfs_progen.h"
#include "../sampler/sar_rfs_sampler.h"
#include "bench.h"

namespace rfs_top {
namespace {

namespace isa = rfs::isa;

// patch geometry of the specification, decoder numbering to patch numbering

int turn(int qubit) { return (qubit % 13) * 13 + 12 - qubit / 13; }
int unturn(int patch) { return 13 * (12 - patch % 13) + patch / 13; }

std::vector<int> check_data(int type, int check) {
  int row = check / 6;
  int col = 2 * (check % 6) + 1 + row % 2;
  std::vector<int> out;
  for (int dr = 0; dr < 2; ++dr) {
    for (int dc = 0; dc < 2; ++dc) {
      int r = row + dr - 1;
      int c = col + dc - 1;
      if (r < 0 || r > 12 || c < 0 || c > 12) continue;
      out.push_back(type == 0 ? 13 * r + c : turn(13 * r + c));
    }
  }
  return out;
}

// the cursor of straight-line code and the events it places

struct Plan {
  Program program;
  uint64_t cursor = 0;
  std::vector<EventSeen> times;  // cycle holds the event time until placed

  uint16_t event(int port, uint32_t mask, uint8_t code, uint16_t delay) {
    cursor += delay;
    times.push_back({cursor, port, mask, code});
    return program.add(isa::event(port, mask, code, delay));
  }
  uint16_t wait(uint32_t delay) {
    cursor += delay;
    return program.add(isa::wait(delay));
  }
  uint16_t add(uint64_t word) { return program.add(word); }
  uint16_t here() const { return program.here(); }
  std::vector<EventSeen> placed(const Bench& b) const {
    std::vector<EventSeen> out = times;
    for (auto& e : out) e.cycle = b.cycle_of(e.cycle);
    return out;
  }
};

EventSeen at_time(const Bench& b, uint64_t time, int port, uint32_t mask, uint8_t code) {
  return {b.cycle_of(time), port, mask, code};
}

// a beat that a table entry of weights 1, 0 and threshold 0 turns into the given bit
void bit_beat(Bench& b, uint64_t at, int qubit, bool bit) {
  int16_t level = static_cast<int16_t>(100 + b.rng.below(20000));
  b.iq(at, qubit, bit ? level : static_cast<int16_t>(-level), static_cast<int16_t>(b.rng.next()));
}

uint32_t counter(Bench& b, int index) { return b.read(kRegCounters + 4 * index); }

uint64_t halt_time(Bench& b) {
  uint64_t lo = b.read(kRegHaltTimeLo);
  return lo | static_cast<uint64_t>(b.read(kRegHaltTimeHi)) << 32;
}

void expect_halt_at(Bench& b, int cause, uint64_t time, uint32_t pc, const std::string& what) {
  uint32_t status = b.read(kRegStatus);
  b.expect((status & 3) == 0, what + ": STATUS.STATE " + std::to_string(status & 3));
  b.expect(((status >> 4) & 7) == static_cast<uint32_t>(cause),
           what + ": STATUS.CAUSE " + std::to_string((status >> 4) & 7) + ", expected " +
               std::to_string(cause));
  b.expect(((status >> 16) & 0x1FFF) == pc, what + ": STATUS.PC " +
                                                std::to_string((status >> 16) & 0x1FFF) +
                                                ", expected " + std::to_string(pc));
  uint64_t seen = halt_time(b);
  b.expect(seen == time, what + ": HALT_TIME " + std::to_string(seen) + ", expected " +
                             std::to_string(time));
}

void clear_status(Bench& b) { b.write_ok(kRegCtrl, b.ctrl_stored | kCtrlClearErrors, "CTRL"); }

// straight-line events and loops

void test_straight_events(Bench& b) {
  Plan p;
  p.wait(120);
  for (int pass = 0; pass < 3; ++pass) {
    for (int port = 0; port < kPorts; ++port) {
      uint16_t delay = port == 0 ? 7 : static_cast<uint16_t>(b.rng.below(3));
      p.event(port, static_cast<uint32_t>(b.rng.next()), static_cast<uint8_t>(b.rng.next()),
              delay);
    }
  }
  p.event(15, 0xFFFFFFFF, 0xFF, 1);
  p.event(0, 0x00000001, 0x01, 0);
  p.add(isa::halt());
  b.load(p.program);
  size_t first = b.events.size();
  b.start();
  b.wait_stopped(2000, "the drain");
  b.expect_events(p.placed(b), first);
  expect_halt_at(b, kCauseHalt, p.program.words.size(), p.program.words.size() - 1, "HALT");
  b.expect(counter(b, kCntEvents) == p.times.size(), "CNT_EVENTS");
  b.expect(b.read(kRegIrqStatus) & kIrqDone, "IRQ_STATUS.DONE clear after the drain");
  b.check_end("end");
}

void test_loops(Bench& b) {
  Plan p;
  p.add(isa::set(1, 5));
  p.wait(60);
  uint16_t outer = p.add(isa::set(2, 3));
  uint16_t inner = p.add(isa::event(3, 0xA0A0, 0x33, 10));
  p.add(isa::loop(2, inner));
  p.add(isa::event(4, 0xB0B0, 0x44, 7));
  p.add(isa::loop(1, outer));
  p.add(isa::set(3, 1));
  p.add(isa::loop(3, 0));  // new value 0, falls through
  p.add(isa::branch(isa::kRegister, 3, false, false, p.here() + 2));
  p.add(isa::event(5, 1, 0x50, 5));
  p.add(isa::event(5, 2, 0x51, 5));
  p.add(isa::set(4, 0xFFFF));
  p.add(isa::branch(isa::kRegister, 4, false, false, p.here() + 2));
  p.add(isa::event(6, 3, 0x60, 5));
  p.add(isa::halt());
  b.load(p.program);

  std::vector<EventSeen> want;
  uint64_t cursor = 60;
  for (int i = 0; i < 5; ++i) {
    for (int j = 0; j < 3; ++j) {
      cursor += 10;
      want.push_back({cursor, 3, 0xA0A0, 0x33});
    }
    cursor += 7;
    want.push_back({cursor, 4, 0xB0B0, 0x44});
  }
  want.push_back({cursor + 5, 5, 2, 0x51});
  want.push_back({cursor + 10, 6, 3, 0x60});
  size_t first = b.events.size();
  b.start();
  for (auto& e : want) e.cycle = b.cycle_of(e.cycle);
  b.wait_stopped(3000, "the drain");
  b.expect_events(want, first);
  b.expect_halt(kCauseHalt, "loops");
  b.check_end("end");
}

// every branch condition, taken and not taken

struct Block {
  uint64_t cond;
  bool taken;
};

void test_branches(Bench& b) {
  for (int q = 0; q < 40; ++q) b.set_table(q, 1, 0, 0);
  for (int q : {200, 300, 336}) b.set_table(q, 1, 0, 0);
  b.set_ctrl(kCtrlReadoutEn);
  QubitSet g0{}, g1{}, g2{}, g3{};
  for (int q : {10, 11, 200}) set_bit(g0, q);  // bits 1 1 1
  for (int q : {12, 13}) set_bit(g1, q);       // bits 1 0
  for (int q : {20, 21, 300}) set_bit(g2, q);  // bits 0 0 1
  b.set_group(0, g0);
  b.set_group(1, g1);
  b.set_group(2, g2);
  b.set_group(3, g3);

  // group 2 reads again after a consume, so its second use waits for new beats
  std::vector<Block> blocks = {
      {isa::branch(isa::kTrigger, 0, false, false, 0), true},
      {isa::branch(isa::kTrigger, 0, true, false, 0), false},
      {isa::branch(isa::kAlways, 0, false, false, 0), true},
      {isa::branch(isa::kAlways, 0, true, false, 0), false},
      {isa::set(2, 0), false},
      {isa::branch(isa::kRegister, 2, false, false, 0), true},
      {isa::branch(isa::kRegister, 2, true, false, 0), false},
      {isa::set(2, 7), false},
      {isa::branch(isa::kRegister, 2, false, false, 0), false},
      {isa::branch(isa::kQubit, 5, false, false, 0), true},
      {isa::branch(isa::kQubit, 6, false, false, 0), false},
      {isa::branch(isa::kQubit, 7, true, false, 0), false},
      {isa::branch(isa::kQubit, 8, true, false, 0), true},
      {isa::branch(isa::kQubit, 336, false, false, 0), true},
      {isa::branch(isa::kGroup, 0, false, false, 0), true},
      {isa::branch(isa::kGroup, 1, true, false, 0), false},
      {isa::branch(isa::kGroup, 3, false, false, 0), false},
      {isa::branch(isa::kGroup, 3, true, false, 0), true},
      {isa::branch(isa::kGroup, 2, false, false, 0, isa::kFrameX), false},
      {isa::branch(isa::kGroup, 2, false, false, 0, isa::kFrameZ), true},
      {isa::branch(isa::kTrigger, 0, false, false, 0), false},
  };
  Plan p;
  std::vector<std::pair<uint64_t, EventSeen>> want;
  int code = 0;
  for (const auto& block : blocks) {
    uint64_t word = block.cond;
    if ((word >> 60) == isa::kSet) {
      p.add(word);
      continue;
    }
    p.wait(200);
    uint16_t branch = p.add(0);
    p.add(isa::event(0, code, static_cast<uint8_t>(2 * code), 10));
    uint16_t skip = p.add(0);
    uint16_t taken = p.add(isa::event(1, code, static_cast<uint8_t>(2 * code + 1), 10));
    p.program.patch(branch, (word & ~isa::field(0xFFF, 16, 12)) | isa::field(taken, 16, 12));
    p.program.patch(skip, isa::branch(isa::kAlways, 0, false, false, p.here()));
    p.cursor += 10;
    want.push_back({p.cursor, {0, block.taken ? 1 : 0, static_cast<uint32_t>(code),
                               static_cast<uint8_t>(2 * code + (block.taken ? 1 : 0))}});
    ++code;
  }
  p.add(isa::halt());
  b.load(p.program);

  // the X frame holds patch qubit 20 through the turn, the Z frame qubit 21
  Record z_record;
  set_bit(z_record.flips, unturn(20));
  Record x_record;
  set_bit(x_record.flips, 21);
  uint64_t now = b.now();
  b.trig(now, now + 60);
  size_t first = b.events.size();
  uint64_t s = b.start();
  b.record(1, s + 20, z_record);
  b.record(0, s + 20, x_record);
  uint64_t t = s + 30;
  for (auto [q, bit] : std::vector<std::pair<int, bool>>{{5, 1},   {6, 0},   {7, 1},  {8, 0},
                                                         {336, 1}, {10, 1},  {11, 1}, {200, 1},
                                                         {12, 1},  {13, 0},  {20, 0}, {21, 0},
                                                         {300, 1}}) {
    bit_beat(b, t++, q, bit);
  }
  // second use of group 2: bits 1 0 1 give 0, and the Z frame adds 1
  b.run_until([&] { return b.now() > t; }, 100, "the beats");
  b.run(300);
  for (auto [q, bit] : std::vector<std::pair<int, bool>>{{20, 1}, {21, 0}, {300, 1}}) {
    bit_beat(b, b.now() + 1, q, bit);
  }
  b.wait_stopped(10000, "the drain");
  std::vector<EventSeen> events;
  for (auto& [time, e] : want) events.push_back(at_time(b, time, e.port, e.mask, e.code));
  b.expect_events(events, first);
  b.expect_halt(kCauseHalt, "branches");
  b.check_end("end");
}

// lead, late events and the flush

void test_event_lead(Bench& b) {
  b.set_table(9, 1, 0, 0);
  b.set_ctrl(kCtrlReadoutEn);
  b.write_ok(kRegIrqEnable, 0xFF, "IRQ_ENABLE");

  // one event at the lead, then one a cycle inside it
  Program a;
  a.add(isa::wait(6));
  a.add(isa::event(0, 1, 0x01, 0));
  a.add(isa::event(1, 2, 0x02, 0));
  a.add(isa::halt());
  b.load(a);
  size_t first = b.events.size();
  b.start();
  b.run(40);
  b.expect_events({}, first);
  expect_halt_at(b, kCauseLate, 3, 2, "late inside the lead");
  b.expect(counter(b, kCntLate) == 1, "CNT_LATE after one late EVENT");
  b.expect(b.read(kRegIrqStatus) & kIrqError, "IRQ_STATUS.ERROR after a late EVENT");
  clear_status(b);

  // the event at the lead is released
  Program c;
  c.add(isa::event(0, 0x5, 0x11, 5));
  c.add(isa::event(3, 0x6, 0x12, 20));
  c.add(isa::halt());
  b.load(c);
  first = b.events.size();
  b.start();
  b.wait_stopped(100, "the drain");
  b.expect_events({at_time(b, 5, 0, 0x5, 0x11), at_time(b, 25, 3, 0x6, 0x12)}, first);
  expect_halt_at(b, kCauseHalt, 3, 2, "HALT after events at the lead");

  // late after a measurement wait: the event of time timer(h) leaves, the next is flushed
  Program d;
  d.add(isa::event(0, 0x7, 0x21, 100));
  d.add(isa::event(1, 0x8, 0x22, 1));
  d.add(isa::branch(isa::kQubit, 9, false, false, 3));
  d.add(isa::event(2, 0x9, 0x23, 0));
  d.add(isa::halt());
  b.load(d);
  first = b.events.size();
  uint64_t s = b.start();
  bit_beat(b, s + 94, 9, false);
  b.run_until([&] { return b.now() > s + 130; }, 200, "the flush");
  b.expect_events({at_time(b, 100, 0, 0x7, 0x21)}, first);
  expect_halt_at(b, kCauseLate, 100, 3, "late after a wait");
  b.expect(counter(b, kCntLate) == 2, "CNT_LATE after two late EVENTs");
  clear_status(b);

  // two events of one port with one time
  Program e;
  e.add(isa::event(4, 0xA, 0x31, 20));
  e.add(isa::event(4, 0xB, 0x32, 0));
  e.add(isa::halt());
  b.load(e);
  first = b.events.size();
  b.start();
  b.run(40);
  b.expect_events({}, first);
  expect_halt_at(b, kCauseLate, 2, 1, "two events of one port in one cycle");

  // a late ROUND
  Program f;
  f.add(isa::round(true, false, false, false, 3));
  f.add(isa::halt());
  b.load(f);
  b.start();
  b.run(20);
  expect_halt_at(b, kCauseLate, 1, 0, "late ROUND");
  b.expect(counter(b, kCntLate) == 4, "CNT_LATE after the late ROUND");
  b.check_end("end");
}

// stalls and error halts

void test_stalls(Bench& b) {
  // horizon
  Program h;
  h.add(isa::wait(20000));
  h.add(isa::event(0, 1, 0x01, 0));
  h.add(isa::event(1, 2, 0x02, 1));
  h.add(isa::halt());
  b.load(h);
  size_t first = b.events.size();
  b.start();
  b.wait_stopped(30000, "the horizon drain");
  b.expect_events({at_time(b, 20000, 0, 1, 0x01), at_time(b, 20001, 1, 2, 0x02)}, first);
  expect_halt_at(b, kCauseHalt, 20000 - kHorizon + 2, 3, "horizon stall");

  // full port
  Plan q;
  q.wait(100);
  for (int k = 0; k < 10; ++k) q.event(2, k, static_cast<uint8_t>(0x40 + k), 50);
  q.add(isa::halt());
  b.load(q.program);
  first = b.events.size();
  b.start();
  b.wait_stopped(2000, "the full-port drain");
  b.expect_events(q.placed(b), first);
  expect_halt_at(b, kCauseHalt, 201, 11, "full-port stall");

  // pending ROUNDs
  Program r;
  r.add(isa::wait(100));
  for (int k = 0; k < 5; ++k) r.add(isa::round(true, false, false, false, 100));
  r.add(isa::halt());
  b.load(r);
  size_t rounds = b.sinks[0].taken.size();
  b.start();
  b.wait_stopped(2000, "the pending drain");
  expect_halt_at(b, kCauseHalt, 202, 6, "pending-ROUND stall");
  b.expect(b.sinks[0].taken.size() == rounds + 5, "five X rounds expected");
  for (size_t k = rounds; k < b.sinks[0].taken.size(); ++k) {
    const RoundBeat& beat = b.sinks[0].taken[k];
    b.expect(beat.index() == k - rounds, "round index " + std::to_string(beat.index()));
    b.expect(beat.valid_from == b.cycle_of(200 + 100 * (k - rounds)) + 1,
             "round " + std::to_string(k - rounds) + " valid in cycle " +
                 std::to_string(beat.valid_from));
  }
  b.expect(counter(b, kCntMissing) == 5 * kChecks, "CNT_MISSING after five empty rounds");

  // wait timeouts, on a qubit and on trig_in
  b.write_ok(kRegTimeout, 50, "TIMEOUT");
  Program t;
  t.add(isa::branch(isa::kQubit, 20, false, false, 0));
  b.load(t);
  b.start();
  b.run(80);
  expect_halt_at(b, kCauseTimeout, 51, 0, "qubit wait timeout");
  b.write_ok(kRegTimeout, 10, "TIMEOUT");
  Program u;
  u.add(isa::set(0, 1));
  u.add(isa::sync(false, false));
  b.load(u);
  b.start();
  b.run(40);
  expect_halt_at(b, kCauseTimeout, 12, 1, "trigger wait timeout");
  b.write_ok(kRegTimeout, 0, "TIMEOUT");
  b.check_end("end");
}

void test_illegal(Bench& b) {
  std::vector<std::pair<std::string, uint64_t>> forms;
  for (uint64_t code : {0, 10, 11, 12, 13, 14, 15}) {
    forms.push_back({"opcode " + std::to_string(code), isa::field(code, 60, 4) | 0x5});
  }
  forms.push_back({"ROUND with no type", isa::round(false, false, true, true, 100)});
  for (uint64_t cond : {5, 6, 7}) {
    forms.push_back({"condition " + std::to_string(cond),
                     isa::op(isa::kBranch, 0) | isa::field(cond, 57, 3)});
  }
  forms.push_back({"GROUP with frame 3", isa::branch(isa::kGroup, 0, false, false, 0,
                                                     static_cast<isa::Frame>(3))});
  forms.push_back({"QUBIT 337", isa::branch(isa::kQubit, 337, false, false, 0)});
  forms.push_back({"QUBIT 511", isa::branch(isa::kQubit, 511, false, false, 0)});
  uint32_t errors = 0;
  for (const auto& [name, word] : forms) {
    Program p;
    p.base = static_cast<uint16_t>(b.rng.below(4000));
    p.add(isa::set(0, 1));
    p.add(word);
    p.add(isa::event(0, 1, 1, 100));
    p.add(isa::halt());
    b.load(p);
    size_t first = b.events.size();
    b.start(p.base);
    b.run(30);
    b.expect_events({}, first);
    expect_halt_at(b, kCauseIllegal, 2, p.base + 1, name);
    b.expect(b.read(kRegIrqStatus) & kIrqError, name + ": IRQ_STATUS.ERROR clear");
    b.write_ok(kRegIrqStatus, kIrqError, "IRQ_STATUS");
    ++errors;
  }

  // straight-line code past the last address
  Program end;
  end.base = 4093;
  end.add(isa::set(0, 1));
  end.add(isa::set(1, 1));
  end.add(isa::event(0, 1, 1, 10));
  b.load(end);
  size_t first = b.events.size();
  b.start(4093);
  b.run(30);
  b.expect_events({}, first);
  expect_halt_at(b, kCauseAddress, 4, 4096, "address past the end");
  // a taken branch at the last address does not halt
  Program wrap;
  wrap.base = 4095;
  wrap.add(isa::branch(isa::kAlways, 0, false, false, 0));
  b.load(wrap);
  b.load_word(0, isa::halt());
  b.start(4095);
  b.run(20);
  expect_halt_at(b, kCauseHalt, 4, 0, "branch from the last address");
  b.check_end("end");
}

// HALT, drain and starts during the drain

void test_halt_drain(Bench& b) {
  b.set_ctrl(kCtrlArm);
  Program p;
  p.add(isa::event(0, 1, 0x01, 100));
  p.add(isa::event(1, 2, 0x02, 50));
  p.add(isa::halt());
  b.load(p);
  size_t first = b.events.size();
  uint64_t s = b.start();
  b.run_until([&] { return b.now() >= s + 40; }, 100, "the drain");
  b.expect((b.read(kRegStatus) & 3) == 2, "STATUS.STATE not DRAINING during the drain");
  b.write_fails(kRegCtrl, kCtrlArm | kCtrlStart, "start during the drain");
  b.write_fails(kRegProgram, 0, "program write during the drain");
  b.write_ok(kRegCtrl, kCtrlArm, "CTRL");
  b.trig(s + 60, s + 70);
  b.run_until([&] { return b.now() >= s + 200; }, 300, "the end of the drain");
  b.expect_events({at_time(b, 100, 0, 1, 0x01), at_time(b, 150, 1, 2, 0x02)}, first);
  expect_halt_at(b, kCauseHalt, 3, 2, "HALT");
  b.expect(b.read(kRegIrqStatus) & kIrqDone, "IRQ_STATUS.DONE");

  // a start after the drain, then one by trig_in
  first = b.events.size();
  b.start();
  b.wait_stopped(300, "the second drain");
  b.expect_events({at_time(b, 100, 0, 1, 0x01), at_time(b, 150, 1, 2, 0x02)}, first);
  first = b.events.size();
  uint64_t pulse = b.now() + 5;
  b.trig(pulse, pulse + 1);
  b.run(400);
  b.start_cycle = pulse + 1;
  b.expect_events({at_time(b, 100, 0, 1, 0x01), at_time(b, 150, 1, 2, 0x02)}, first);

  // trig_in and a start write in one cycle give one start
  first = b.events.size();
  b.write_ok(kRegEntry, 0, "ENTRY");
  ApbAccess both;
  both.write = true;
  both.addr = kRegCtrl;
  both.data = kCtrlArm | kCtrlStart;
  both.at = b.now() + 3;
  bool both_error = true;
  both.done = [&](uint32_t, bool error, uint64_t) { both_error = error; };
  b.apb.push(both);
  b.trig(both.at, both.at + 1);
  b.run(400);
  b.start_cycle = both.at + 1;
  b.expect(!both_error, "start write in the cycle of a trig_in start gave pslverr");
  b.expect_events({at_time(b, 100, 0, 1, 0x01), at_time(b, 150, 1, 2, 0x02)}, first);
  b.set_ctrl(0);
  b.check_end("end");
}

// STOP and APB writes while running

void test_stop_mid_run(Bench& b) {
  Plan p;
  p.wait(50);
  for (int k = 0; k < 40; ++k) p.event(k % kPorts, k, static_cast<uint8_t>(k), 25);
  p.add(isa::halt());
  b.load(p.program);
  QubitSet group{};
  set_bit(group, 3);
  set_bit(group, 336);
  b.set_group(1, group);
  b.set_table(7, 11, 22, 33);
  b.set_ctrl(kCtrlReadoutEn);
  size_t first = b.events.size();
  uint64_t s = b.start();

  b.write_fails(kRegProgram + 8, 0xDEADBEEF, "program write while running");
  b.write_fails(kRegProgram + 12, 0xDEADBEEF, "program write while running");
  b.write_fails(kRegGroup + 0x40 + 40, 0x1, "group write while running");
  b.write_fails(kRegTable + 8 * 7, 0x1, "table write with readout enabled");
  bool error = false;
  b.read(kRegProgram + 8, &error);
  b.expect(error, "program read while running gave no pslverr");
  b.write_fails(kRegCtrl, kCtrlStart | kCtrlReadoutEn, "start while running");
  b.write_fails(kRegCtrl, kCtrlStart | kCtrlStop | kCtrlReadoutEn, "START with STOP");
  b.write_fails(kRegId, 0, "write of ID");
  b.write_fails(kRegCounters, 0, "write of a counter");
  b.write_fails(0x0034, 0, "write to no register");
  b.read(0x0038, &error);
  b.expect(error, "read of no register gave no pslverr");
  b.write_fails(kRegTable + 8 * 337, 0, "table entry past the last qubit");

  b.run_until([&] { return b.now() >= s + 300; }, 400, "the stop time");
  bool stop_error = true;
  uint64_t h = b.write_at(kRegCtrl, kCtrlStop | kCtrlReadoutEn, &stop_error) + 1;
  b.expect(!stop_error, "STOP gave pslverr");
  b.run(1200);
  std::vector<EventSeen> want;
  for (const auto& e : p.placed(b)) {
    if (e.cycle <= h) want.push_back(e);
  }
  b.expect_events(want, first);
  uint32_t status = b.read(kRegStatus);
  b.expect(((status >> 4) & 7) == kCauseStop, "STATUS.CAUSE after STOP");
  b.expect(halt_time(b) == b.timer_at(h), "HALT_TIME after STOP");
  b.expect((b.read(kRegIrqStatus) & (kIrqDone | kIrqError)) == 0, "STOP set DONE or ERROR");

  // nothing was written
  b.write_ok(kRegCtrl, 0, "CTRL");
  uint64_t word = p.program.words[1];
  b.expect(b.read(kRegProgram + 8) == static_cast<uint32_t>(word), "program word 1 low");
  b.expect(b.read(kRegProgram + 12) == static_cast<uint32_t>(word >> 32), "program word 1 high");
  b.expect(b.read(kRegGroup + 0x40 + 40) == 1u << 16, "group 1 word 10");
  b.expect(b.read(kRegTable + 8 * 7) == (11u | 22u << 16), "table entry 7 weights");
  b.expect(b.read(kRegTable + 8 * 7 + 4) == 33u, "table entry 7 threshold");
  b.write_ok(kRegCtrl, kCtrlStop, "STOP while stopped");
  b.expect(((b.read(kRegStatus) >> 4) & 7) == kCauseStop, "STOP while stopped changed the cause");

  // stop while draining gives the HALT as the program counter
  Program d;
  d.add(isa::event(0, 1, 1, 500));
  d.add(isa::halt());
  b.load(d);
  s = b.start();
  b.run(50);
  h = b.write_at(kRegCtrl, kCtrlStop, &stop_error) + 1;
  b.run(600);
  expect_halt_at(b, kCauseStop, b.timer_at(h), 1, "stop while draining");
  b.check_end("end");
}

// reset with events queued, then traffic in the first cycle out of reset

void test_reset_mid_run(Bench& b) {
  Plan p;
  p.wait(60);
  for (int k = 0; k < 24; ++k) p.event(k % kPorts, k, static_cast<uint8_t>(k), 20);
  p.add(isa::halt());
  b.load(p.program);
  b.set_table(4, 1, 0, 0);
  b.set_ctrl(kCtrlReadoutEn);
  b.start();
  b.run(static_cast<uint64_t>(b.test.integer("reset_at", 200)));
  size_t first = b.events.size();
  int low = static_cast<int>(b.test.integer("reset_low", 3));
  uint64_t out = b.now() + low;
  bit_beat(b, out, 4, true);
  Record r;
  r.failed = true;
  r.rounds = 3;
  b.record(0, out, r);
  ApbAccess access;
  access.at = out;
  access.addr = kRegCounters + 4 * kCntIqDrop;
  uint32_t drops = 0xFFFFFFFF;
  access.done = [&](uint32_t value, bool, uint64_t) { drops = value; };
  b.apb.push(access);
  b.reset(low);
  b.run(40);
  b.expect(b.events.size() == first, "events after reset");
  b.expect(drops == 0, "CNT_IQ_DROP read in the first access after reset");
  b.expect(counter(b, kCntIqDrop) == 1, "beat in the first cycle after reset not dropped");
  b.expect(counter(b, kCntRecordsX) == 1, "record in the first cycle after reset not taken");
  uint32_t status = b.read(kRegStatus);
  b.expect(status == (1u << 9), "STATUS after reset and a failed record");

  // the program survives reset and runs again
  first = b.events.size();
  b.start();
  b.wait_stopped(2000, "the drain");
  b.expect_events(p.placed(b), first);
  b.check_end("end");
}

// discrimination

void test_discrimination(Bench& b) {
  struct Entry {
    int16_t wi, wq;
    int32_t th;
    int16_t i, q;
    bool bit;
  };
  const int32_t s1 = 2 * 32767 * 32767;
  const int32_t s2 = -2 * 32768 * 32767;
  const int32_t s3 = 1073741824 + 32767 * 32767;
  const int32_t s4 = -2 * 32767 * 32768;
  std::vector<Entry> entries = {
      {32767, 32767, s1, 32767, 32767, true},
      {32767, 32767, s1 + 1, 32767, 32767, false},
      {-32768, -32768, s2, 32767, 32767, true},
      {-32768, -32768, s2 + 1, 32767, 32767, false},
      {-32768, -32768, 0x7FFFFFFF, -32768, -32768, true},
      {-32768, 32767, s3, -32768, 32767, true},
      {-32768, 32767, s3 + 1, -32768, 32767, false},
      {32767, 32767, s4, -32768, -32768, true},
      {32767, 32767, s4 + 1, -32768, -32768, false},
      {32767, 32767, INT32_MIN, -32768, -32768, true},
      {0, 0, 0, 1234, -1234, true},
      {0, 0, 1, 1234, -1234, false},
      {-32768, 0, 0, -32768, 5, true},
      {-32768, 0, 0, 1, 5, false},
      {0, -32768, -32768, 0, 1, true},
      {0, -32768, -32767, 0, 1, false},
  };
  std::vector<bool> bits(kChecks);
  for (int c = 0; c < kChecks; ++c) {
    if (c < static_cast<int>(entries.size())) {
      const Entry& e = entries[c];
      b.set_table(kXBase + c, e.wi, e.wq, e.th);
      bits[c] = e.bit;
    } else {
      int16_t wi = static_cast<int16_t>(b.rng.next());
      int16_t wq = static_cast<int16_t>(b.rng.next());
      int32_t th = static_cast<int32_t>(b.rng.next());
      b.set_table(kXBase + c, wi, wq, th);
      bits[c] = false;
    }
  }
  b.set_table(7, 1, 0, 0);

  Program p;
  p.add(isa::round(true, false, false, false, 3000));
  p.add(isa::halt());
  b.load(p);
  b.write_fails(kRegTable, 0, "table write with a strobe clear", 0x7);
  b.set_ctrl(kCtrlReadoutEn);
  b.write_fails(kRegTable + 8 * kXBase, 0, "table write with readout enabled");
  uint64_t s = b.start();

  // dropped numbers, reserved bits ignored, extreme and random entries
  uint64_t t = s + 10;
  for (uint16_t q : {337, 400, 511, 0xFFFF}) {
    Beat beat;
    beat.at = t++;
    beat.qubit = q;
    b.iq_source.push(beat);
  }
  for (int c = 0; c < kChecks; ++c) {
    Beat beat;
    beat.at = t++;
    beat.qubit = static_cast<uint16_t>(kXBase + c);
    beat.reserved = static_cast<uint16_t>(b.rng.next());
    if (c < static_cast<int>(entries.size())) {
      beat.i = entries[c].i;
      beat.q = entries[c].q;
    } else {
      beat.i = static_cast<int16_t>(b.rng.next());
      beat.q = static_cast<int16_t>(b.rng.next());
    }
    b.iq_source.push(beat);
  }
  b.wait_stopped(4000, "the round");
  b.expect(b.sinks[0].taken.size() == 1, "one X round expected");
  if (!b.sinks[0].taken.empty()) {
    const RoundBeat& beat = b.sinks[0].taken.back();
    for (int c = 0; c < static_cast<int>(entries.size()); ++c) {
      b.expect(beat.bit(c) == bits[c], "check " + std::to_string(c) + " bit " +
                                           std::to_string(beat.bit(c)) + ", expected " +
                                           std::to_string(bits[c]));
    }
  }
  b.expect(counter(b, kCntIqDrop) == 4, "CNT_IQ_DROP after four numbers past the last qubit");
  b.expect(counter(b, kCntIq) == kChecks, "CNT_IQ");

  // readout disabled: dropped; the enable of the beat's cycle decides
  b.set_ctrl(0);
  uint32_t drops = counter(b, kCntIqDrop);
  bit_beat(b, b.now() + 2, 7, true);
  b.run(10);
  b.expect(counter(b, kCntIqDrop) == drops + 1, "beat with readout disabled not dropped");
  ApbAccess enable;
  enable.write = true;
  enable.addr = kRegCtrl;
  enable.data = kCtrlReadoutEn;
  enable.at = b.now() + 5;
  uint64_t written = 0;
  enable.done = [&](uint32_t, bool, uint64_t cycle) { written = cycle; };
  b.apb.push(enable);
  bit_beat(b, enable.at + 1, 7, true);
  bit_beat(b, enable.at + 2, 7, true);
  b.run(20);
  b.ctrl_stored = kCtrlReadoutEn;
  b.expect(written == enable.at + 1, "CTRL write did not complete in its first access cycle");
  b.expect(counter(b, kCntIqDrop) == drops + 2, "beat in the cycle of the enable write");
  b.expect(counter(b, kCntIq) == kChecks + 1, "beat after the enable write");
  b.write_fails(kRegTable + 8 * kXBase + 4, 0, "table write with readout enabled");
  b.set_ctrl(0);
  b.expect(b.read(kRegTable + 8 * kXBase + 4) == static_cast<uint32_t>(entries[0].th),
           "table threshold after a refused write");
  b.check_end("end");
}

// measurement feedback

void test_active_reset(Bench& b) {
  for (int q = 30; q < 34; ++q) b.set_table(q, 1, 0, 0);
  b.write_ok(kRegTimeout, 300, "TIMEOUT");
  Program p;
  p.add(isa::wait(20));
  uint16_t b1 = p.add(0);
  p.add(isa::event(3, 0x0F, 0x0F, 0));
  uint16_t j1 = p.add(0);
  uint16_t t1 = p.add(isa::event(3, 0xF1, 0xF1, 0));
  p.patch(b1, isa::branch(isa::kQubit, 30, false, true, t1));
  uint16_t b2 = p.add(0);
  p.patch(j1, isa::branch(isa::kAlways, 0, false, false, b2));
  p.add(isa::event(4, 0x0F, 0x0F, 0));
  uint16_t j2 = p.add(0);
  uint16_t t2 = p.add(isa::event(4, 0xF1, 0xF1, 0));
  p.patch(b2, isa::branch(isa::kQubit, 31, false, true, t2));
  uint16_t rest = p.add(isa::wait(300));
  p.patch(j2, isa::branch(isa::kAlways, 0, false, false, rest));

  // result and consume of qubit 32 in one cycle
  uint16_t b3 = p.add(0);
  p.add(isa::event(5, 0x10, 0x10, 50));
  uint16_t j3 = p.add(0);
  uint16_t t3 = p.add(isa::event(5, 0x11, 0x11, 50));
  p.patch(b3, isa::branch(isa::kQubit, 32, false, false, t3));
  uint16_t b4 = p.add(0);
  p.patch(j3, isa::branch(isa::kAlways, 0, false, false, b4));
  p.add(isa::event(6, 0x20, 0x20, 50));
  uint16_t j4 = p.add(0);
  uint16_t t4 = p.add(isa::event(6, 0x21, 0x21, 50));
  p.patch(b4, isa::branch(isa::kQubit, 32, false, false, t4));
  uint16_t tail = p.add(isa::branch(isa::kQubit, 33, false, true, 0));
  p.patch(j4, isa::branch(isa::kAlways, 0, false, false, tail));
  p.add(isa::halt());
  b.load(p);
  b.set_ctrl(kCtrlReadoutEn);
  size_t first = b.events.size();
  uint64_t s = b.start();
  bit_beat(b, s + 200, 30, true);
  bit_beat(b, s + 400, 31, false);
  bit_beat(b, s + 650, 32, false);
  bit_beat(b, s + 651, 32, true);
  b.wait_stopped(3000, "the timeout");

  std::vector<EventSeen> seen(b.events.begin() + first, b.events.end());
  auto find = [&](int port) -> const EventSeen* {
    for (const auto& e : seen) {
      if (e.port == port) return &e;
    }
    return nullptr;
  };
  const EventSeen* taken = find(3);
  const EventSeen* fall = find(4);
  b.expect(taken && taken->code == 0xF1, "taken path event missing on port 3");
  b.expect(fall && fall->code == 0x0F, "fall-through event missing on port 4");
  if (taken) b.target("feedback_taken", static_cast<double>(taken->cycle - (s + 200)), 16);
  if (fall) b.target("feedback_fall_through", static_cast<double>(fall->cycle - (s + 400)), 16);
  const EventSeen* first_read = find(5);
  const EventSeen* second_read = find(6);
  b.expect(first_read && first_read->code == 0x10, "the consume did not read the old bit");
  b.expect(second_read && second_read->code == 0x21, "the new bit was not fresh after the consume");
  uint32_t status = b.read(kRegStatus);
  b.expect(((status >> 4) & 7) == kCauseTimeout, "measurement wait did not time out");
  b.expect(((status >> 16) & 0x1FFF) == tail, "STATUS.PC after the timeout");
  b.write_ok(kRegTimeout, 0, "TIMEOUT");
  b.check_end("end");
}

// rounds

void test_rounds(Bench& b) {
  for (int q = 0; q < kQubits; ++q) b.set_table(q, 1, 0, 0);
  Program p;
  p.add(isa::round(true, true, false, false, 1000));
  p.add(isa::round(true, false, false, false, 1000));
  p.add(isa::round(true, false, false, false, 1000));
  p.add(isa::round(true, false, false, false, 1000));
  p.add(isa::round(true, true, true, true, 1000));
  p.add(isa::round(true, false, false, false, 1000));
  p.add(isa::halt());
  b.load(p);
  b.set_ctrl(kCtrlReadoutEn);
  uint64_t s = b.start();
  std::vector<std::vector<bool>> want_x;
  std::vector<bool> bits(kChecks), zbits(kChecks);

  // round 0: every check of both types
  uint64_t t = s + 100;
  for (int c = 0; c < kChecks; ++c) {
    bits[c] = b.rng.chance(0.5);
    zbits[c] = b.rng.chance(0.5);
    bit_beat(b, t++, kXBase + c, bits[c]);
    bit_beat(b, t++, kZBase + c, zbits[c]);
  }
  uint64_t last_x = t - 2;
  uint64_t last_z = t - 1;
  want_x.push_back(bits);

  // round 1: check 5 twice, the later bit wins
  t = s + 1100;
  bit_beat(b, t++, kXBase + 5, true);
  bits[5] = false;
  for (int c = 0; c < kChecks; ++c) {
    if (c != 5) bits[c] = b.rng.chance(0.5);
    bit_beat(b, t++, kXBase + c, bits[c]);
  }
  want_x.push_back(bits);

  // round 2: four checks missing at the deadline keep the bits of round 1
  t = s + 2100;
  for (int c = 0; c < kChecks; ++c) {
    if (c % 21 == 3) continue;
    bits[c] = b.rng.chance(0.5);
    bit_beat(b, t++, kXBase + c, bits[c]);
  }
  want_x.push_back(bits);

  // round 3: the last check is visible in the deadline cycle
  t = b.cycle_of(4000) - kResultLatency - kChecks + 1;
  for (int c = 0; c < kChecks; ++c) {
    bits[c] = b.rng.chance(0.5);
    bit_beat(b, t++, kXBase + c, bits[c]);
  }
  want_x.push_back(bits);

  // round 4: from data for both types, final
  t = s + 4100;
  std::vector<bool> data(kDataQubits);
  for (int d = 0; d < kDataQubits; ++d) {
    data[d] = b.rng.chance(0.5);
    bit_beat(b, t++, d, data[d]);
  }
  uint64_t last_data = t - 1;
  std::vector<bool> data_x(kChecks), data_z(kChecks);
  for (int c = 0; c < kChecks; ++c) {
    for (int d : check_data(0, c)) data_x[c] = data_x[c] != data[d];
    for (int d : check_data(1, c)) data_z[c] = data_z[c] != data[d];
  }
  want_x.push_back(data_x);
  want_x.push_back(std::vector<bool>(kChecks));

  b.wait_stopped(8000, "the rounds");
  const auto& xs = b.sinks[0].taken;
  const auto& zs = b.sinks[1].taken;
  b.expect(xs.size() == 6 && zs.size() == 2, "round beats: " + std::to_string(xs.size()) +
                                                  " X and " + std::to_string(zs.size()) + " Z");
  const uint32_t want_index[] = {0, 1, 2, 3, 4, 0};
  for (size_t k = 0; k < std::min<size_t>(xs.size(), 6); ++k) {
    b.expect(xs[k].index() == want_index[k], "X round " + std::to_string(k) + " index " +
                                                 std::to_string(xs[k].index()));
    b.expect(xs[k].final_round() == (k == 4), "X round " + std::to_string(k) + " final flag");
    for (int c = 0; c < kChecks; ++c) {
      if (xs[k].bit(c) != want_x[k][c]) {
        b.expect(false, "X round " + std::to_string(k) + " check " + std::to_string(c));
        break;
      }
    }
  }
  if (xs.size() >= 4) {
    b.target("round_latency_x", static_cast<double>(xs[0].valid_from - last_x), 8);
    b.expect(xs[3].valid_from == b.cycle_of(4000) + 1, "round 3 closed off its deadline cycle");
  }
  if (zs.size() == 2) {
    b.target("round_latency_z", static_cast<double>(zs[0].valid_from - last_z), 8);
    for (int c = 0; c < kChecks; ++c) {
      b.expect(zs[0].bit(c) == zbits[c], "Z round 0 check " + std::to_string(c));
      b.expect(zs[1].bit(c) == data_z[c], "Z round from data check " + std::to_string(c));
    }
    b.expect(zs[1].index() == 1 && zs[1].final_round(), "Z round from data index or flag");
    b.target("round_latency_data", static_cast<double>(zs[1].valid_from - last_data), 16);
  }
  b.expect(counter(b, kCntDuplicate) == 1, "CNT_DUPLICATE");
  b.expect(counter(b, kCntMissing) == 4 + kChecks, "CNT_MISSING");
  b.expect(counter(b, kCntRoundsX) == 6 && counter(b, kCntRoundsZ) == 2, "CNT_ROUNDS");
  b.check_end("end");
}

// decoder stalls, overrun and the frame wait after a clear

Program round_train(int before, int after, bool frame_wait) {
  Program p;
  p.add(isa::wait(100));
  p.add(isa::set(0, static_cast<uint16_t>(before)));
  uint16_t loop1 = p.add(isa::round(true, true, false, false, 575));
  p.add(isa::loop(0, loop1));
  p.add(isa::round(true, true, true, false, 575));
  p.add(isa::set(1, static_cast<uint16_t>(after)));
  uint16_t loop2 = p.add(isa::round(true, true, false, false, 575));
  p.add(isa::loop(1, loop2));
  p.add(isa::round(true, true, true, false, 575));
  if (frame_wait) {
    p.add(isa::sync(true, true));
    p.add(isa::event(9, 0x99, 0x99, 0));
  }
  p.add(isa::halt());
  return p;
}

void check_indexes(Bench& b, int type, size_t from, const std::vector<uint32_t>& want) {
  const auto& beats = b.sinks[type].taken;
  b.expect(beats.size() - from == want.size(),
           std::to_string(beats.size() - from) + " round beats, expected " +
               std::to_string(want.size()));
  for (size_t k = 0; k < want.size() && from + k < beats.size(); ++k) {
    if (beats[from + k].index() != want[k]) {
      b.expect(false, "round beat " + std::to_string(k) + " index " +
                          std::to_string(beats[from + k].index()) + ", expected " +
                          std::to_string(want[k]));
      return;
    }
  }
}

void test_decoder_stall(Bench& b) {
  int stall = static_cast<int>(b.test.integer("stall", 7475));
  b.load(round_train(12, 19, false));
  size_t from[2] = {b.sinks[0].taken.size(), b.sinks[1].taken.size()};
  b.start();
  b.run_until([&] { return b.sinks[1].taken.size() - from[1] == 13; }, 20000, "the final round");
  for (int t = 0; t < 2; ++t) b.sinks[t].hold_until(b.now() + stall);
  b.wait_stopped(40000, "the first train");
  b.run(200);
  std::vector<uint32_t> want;
  for (uint32_t k = 0; k < 13; ++k) want.push_back(k);
  for (uint32_t k = 0; k < 20; ++k) want.push_back(k);
  check_indexes(b, 0, from[0], want);
  check_indexes(b, 1, from[1], want);
  b.expect(counter(b, kCntOverrun) == 0, "overrun on a stall of " + std::to_string(stall));

  // a longer stall drops rounds and sets frame-invalid
  from[0] = b.sinks[0].taken.size();
  from[1] = b.sinks[1].taken.size();
  b.start();
  b.run_until([&] { return b.sinks[1].taken.size() - from[1] == 13; }, 20000, "the final round");
  for (int t = 0; t < 2; ++t) b.sinks[t].hold_until(b.now() + 575 * 19);
  b.wait_stopped(40000, "the second train");
  b.run(200);
  uint32_t overruns = counter(b, kCntOverrun);
  b.expect(overruns > 0, "no overrun after a stall of 19 rounds");
  uint32_t status = b.read(kRegStatus);
  b.expect(status & (1u << 9), "STATUS.FRAME_INVALID clear after an overrun");
  uint32_t irq = b.read(kRegIrqStatus);
  b.expect((irq & (kIrqOverrun | kIrqInvalid)) == (kIrqOverrun | kIrqInvalid),
           "IRQ_STATUS.OVERRUN or INVALID clear after an overrun");
  b.note("overruns " + std::to_string(overruns));

  // FRAME_CLEAR, then a clean run whose frame wait ends on the records
  b.write_ok(kRegCtrl, kCtrlFrameClear, "FRAME_CLEAR");
  b.expect((b.read(kRegStatus) & (3u << 8)) == (1u << 8), "frame not current after the clear");
  b.load(round_train(2, 1, true));
  from[0] = b.sinks[0].taken.size();
  from[1] = b.sinks[1].taken.size();
  size_t first = b.events.size();
  b.start();
  b.run_until([&] { return b.sinks[1].taken.size() - from[1] == 5; }, 20000, "the clean run");
  Record x, z;
  x.rounds = 5;
  z.rounds = 5;
  set_bit(x.flips, 17);
  set_bit(z.flips, 18);
  uint64_t r = b.now() + 20;
  b.record(0, r - 3, x);
  b.record(1, r, z);
  b.wait_stopped(2000, "the frame wait");
  b.expect(b.events.size() == first + 1, "no event after the frame wait");
  if (b.events.size() > first) {
    b.target("frame_feed_forward_sync", static_cast<double>(b.events[first].cycle - r), 12);
  }
  b.expect_halt(kCauseHalt, "clean run");
  b.check_end("end");
}

// records and the frame

void test_records(Bench& b) {
  for (int d = 0; d < kDataQubits; ++d) b.set_table(d, 1, 0, 0);
  QubitSet group{};
  for (int d : {0, 1, 13, 14}) set_bit(group, d);
  b.set_group(1, group);

  // rounds sent, a frame wait that records end, and a frame-conditioned branch
  Program p;
  p.add(isa::round(true, true, false, false, 300));
  p.add(isa::round(true, true, true, false, 300));
  p.add(isa::branch(isa::kQubit, 2, false, false, p.here() + 1));
  p.add(isa::sync(true, true));
  p.add(isa::event(7, 0x77, 0x77, 0));
  uint16_t br = p.add(0);
  p.add(isa::event(8, 0x80, 0x80, 0));
  uint16_t j = p.add(0);
  uint16_t t = p.add(isa::event(8, 0x81, 0x81, 0));
  uint16_t end = p.add(isa::frame_clear());
  p.add(isa::halt());
  p.patch(br, isa::branch(isa::kGroup, 1, false, true, t, isa::kFrameZ));
  p.patch(j, isa::branch(isa::kAlways, 0, false, false, end));
  b.load(p);
  b.set_ctrl(kCtrlReadoutEn);
  size_t first = b.events.size();
  uint64_t s = b.start();

  // X records feed the Z frame directly, Z records the X frame through the turn
  Record x1, z1, z2;
  x1.rounds = 2;
  for (int d : {0, 5, 100, 168}) set_bit(x1.flips, d);
  z1.rounds = 1;
  for (int d : {0, 13, 167}) set_bit(z1.flips, d);
  z2.rounds = 1;
  set_bit(z2.flips, 50);
  bit_beat(b, s + 650, 2, true);
  b.record(0, s + 700, x1);
  b.record(1, s + 720, z1);
  uint64_t last = s + 900;
  b.record(1, last, z2);
  // group 1 results 1 0 0 0 and the Z frame holds qubit 0 of the group: value 0
  for (auto [d, bit] : std::vector<std::pair<int, bool>>{{0, 1}, {1, 0}, {13, 0}, {14, 0}}) {
    bit_beat(b, s + 800 + d, d, bit);
  }
  b.wait_stopped(3000, "the frame run");
  std::vector<EventSeen> seen(b.events.begin() + first, b.events.end());
  b.expect(seen.size() == 2, std::to_string(seen.size()) + " events, expected 2");
  if (seen.size() == 2) {
    b.target("frame_feed_forward", static_cast<double>(seen[0].cycle - last), 12);
    b.expect(seen[1].code == 0x80, "group with the Z frame took the wrong path");
  }
  b.expect(b.read(kRegFrameX) == 0 && b.read(kRegFrameZ) == 0, "frames after FRAME CLEAR");
  b.expect(b.read(kRegSentX) == 2 && b.read(kRegCoveredX) == 2, "SENT_X or COVERED_X");

  // frame bits read back in patch numbering
  Record x2, z3;
  for (int d : {3, 40, 168}) set_bit(x2.flips, d);
  for (int d : {1, 160}) set_bit(z3.flips, d);
  b.record(0, b.now() + 2, x2);
  b.record(1, b.now() + 2, z3);
  b.run(10);
  uint32_t zf[6], xf[6];
  for (int k = 0; k < 6; ++k) {
    zf[k] = b.read(kRegFrameZ + 4 * k);
    xf[k] = b.read(kRegFrameX + 4 * k);
  }
  for (int d : {3, 40, 168}) b.expect((zf[d / 32] >> (d % 32)) & 1, "Z frame bit " + std::to_string(d));
  for (int d : {1, 160}) {
    int q = turn(d);
    b.expect((xf[q / 32] >> (q % 32)) & 1, "X frame bit " + std::to_string(q));
  }
  b.expect(b.read(kRegCoveredX) == 2, "COVERED_X after a record of 0 rounds");

  // a failed record and a closing record set frame-invalid; a frame wait then halts
  Record failed;
  failed.failed = true;
  b.record(0, b.now() + 1, failed);
  Record closing;
  closing.failed = true;
  closing.last = true;
  closing.rounds = 0;
  b.record(1, b.now() + 3, closing);
  b.run(10);
  b.expect(b.read(kRegStatus) & (1u << 9), "FRAME_INVALID after a failed record");
  b.expect(counter(b, kCntFailed) == 2, "CNT_FAILED");
  b.expect((b.read(kRegIrqStatus) & (kIrqFailed | kIrqInvalid)) == (kIrqFailed | kIrqInvalid),
           "IRQ_STATUS.FAILED or INVALID");
  Program w;
  w.add(isa::sync(true, false));
  w.add(isa::halt());
  b.load(w);
  b.start();
  b.run(20);
  expect_halt_at(b, kCauseFrame, 1, 0, "frame wait with frame-invalid");

  // the decoder reset alone: rounds sent, no record, until the APB clear
  b.write_ok(kRegCtrl, b.ctrl_stored | kCtrlFrameClear, "FRAME_CLEAR");
  Program r;
  r.add(isa::round(true, true, false, false, 100));
  r.add(isa::round(true, true, true, false, 100));
  r.add(isa::halt());
  b.load(r);
  b.start();
  b.wait_stopped(1000, "the rounds");
  b.expect((b.read(kRegStatus) & (3u << 8)) == 0, "frame current with no records");
  b.write_ok(kRegCtrl, b.ctrl_stored | kCtrlFrameClear, "FRAME_CLEAR");
  b.run(3);
  b.expect((b.read(kRegStatus) & (3u << 8)) == (1u << 8), "frame not current after the clear");
  b.expect(b.read(kRegSentZ) == b.read(kRegCoveredZ), "COVERED_Z not equal to SENT_Z");

  // a late record for rounds before the clear leaves the frame not current
  Record stale;
  stale.rounds = 1;
  b.record(0, b.now() + 1, stale);
  b.run(6);
  b.expect((b.read(kRegStatus) & (1u << 8)) == 0, "frame current with covered above sent");
  b.check_end("end");
}

// frame clears meeting records and overruns

uint32_t frame_word(Bench& b, int type, int qubit) {
  return b.read(static_cast<uint16_t>((type ? kRegFrameZ : kRegFrameX) + 4 * (qubit / 32)));
}

bool frame_bit(Bench& b, int type, int qubit) {
  return (frame_word(b, type, qubit) >> (qubit % 32)) & 1;
}

void test_frame_clear_record(Bench& b) {
  // 255 rounds of both types, so that the clear below carries out of the low bits of the counts
  Program p;
  p.add(isa::set(0, 255));
  uint16_t top = p.add(isa::round(true, true, false, false, 8));
  p.add(isa::loop(0, top));
  p.add(isa::halt());
  b.load(p);
  b.start();
  b.wait_stopped(5000, "the 255 rounds");
  b.expect(b.read(kRegSentX) == 255 && b.read(kRegSentZ) == 255, "SENT_X or SENT_Z after 255");

  Record before;
  set_bit(before.flips, 100);
  b.record(0, b.now() + 2, before);
  b.run(8);
  b.expect(frame_bit(b, 1, 100), "Z frame bit 100 before the clear");

  // CTRL.FRAME_CLEAR and a record of each type in its access cycle
  Record x;
  x.rounds = 1;
  set_bit(x.flips, 7);
  Record z;
  z.rounds = 2;
  set_bit(z.flips, 30);
  ApbAccess clear;
  clear.write = true;
  clear.addr = kRegCtrl;
  clear.data = b.ctrl_stored | kCtrlFrameClear;
  clear.at = b.now() + 2;
  uint64_t cleared = 0;
  bool clear_error = true;
  clear.done = [&](uint32_t, bool error, uint64_t cycle) {
    cleared = cycle;
    clear_error = error;
  };
  b.apb.push(clear);
  b.record(0, clear.at + 1, x);
  b.record(1, clear.at + 1, z);
  b.run(10);
  b.expect(!clear_error, "FRAME_CLEAR gave pslverr");
  b.expect(!b.records[0].taken.empty() && b.records[0].taken.back() == cleared &&
               !b.records[1].taken.empty() && b.records[1].taken.back() == cleared,
           "records not taken in the cycle of the FRAME_CLEAR write");
  b.expect(!frame_bit(b, 1, 100), "Z frame bit 100 survived the clear");
  b.expect(frame_bit(b, 1, 7), "Z frame bit 7 of the record in the clear cycle");
  b.expect(frame_bit(b, 0, turn(30)), "X frame bit of the Z record in the clear cycle");
  b.expect(b.read(kRegCoveredX) == 256, "COVERED_X after the clear and a record of 1 round");
  b.expect(b.read(kRegCoveredZ) == 257, "COVERED_Z after the clear and a record of 2 rounds");
  b.expect((b.read(kRegStatus) & (1u << 8)) == 0, "frame current with covered above sent");

  // FRAME CLEAR as the first instruction and a record in its issue cycle
  Program c;
  c.add(isa::frame_clear());
  c.add(isa::halt());
  b.load(c);
  Record late;
  late.rounds = 3;
  set_bit(late.flips, 9);
  uint64_t s = b.start();
  b.record(0, s + 2, late);
  b.wait_stopped(100, "the FRAME CLEAR run");
  b.run(4);
  b.expect(!b.records[0].taken.empty() && b.records[0].taken.back() == s + 2,
           "record not taken in the issue cycle of FRAME CLEAR");
  b.expect(!frame_bit(b, 1, 7) && frame_bit(b, 1, 9), "Z frame after FRAME CLEAR and a record");
  b.expect(frame_word(b, 0, turn(30)) == 0, "X frame not cleared by FRAME CLEAR");
  b.expect(b.read(kRegCoveredX) == 258, "COVERED_X after FRAME CLEAR and a record of 3 rounds");

  // the seventeenth round overruns the held X queue in the cycle of a FRAME_CLEAR write
  Program o;
  o.add(isa::wait(100));
  o.add(isa::set(0, 17));
  top = o.add(isa::round(true, false, false, false, 20));
  o.add(isa::loop(0, top));
  o.add(isa::halt());
  b.load(o);
  b.write_ok(kRegCtrl, b.ctrl_stored | kCtrlFrameClear, "FRAME_CLEAR");
  uint32_t overruns = counter(b, kCntOverrun);
  b.sinks[0].hold(true);
  s = b.start();
  uint64_t drop = b.cycle_of(100 + 20 * 17);
  ApbAccess again = clear;
  again.at = drop - 1;
  cleared = 0;
  b.apb.push(again);
  b.run_until([&] { return b.now() > drop + 4; }, 1000, "the overrun");
  b.expect(cleared == drop, "FRAME_CLEAR not written in the cycle of the overrun");
  b.expect(counter(b, kCntOverrun) == overruns + 1, "CNT_OVERRUN after the seventeenth round");
  b.expect(b.read(kRegStatus) & (1u << 9), "FRAME_INVALID clear after an overrun at a clear");
  b.sinks[0].hold(false);
  b.wait_stopped(1000, "the overrun run");
  b.check_end("end");
}

// a timeout past 16 bits of cycles

void test_long_timeout(Bench& b) {
  const uint32_t length = static_cast<uint32_t>(b.test.integer("length", 65537));
  b.write_ok(kRegTimeout, length, "TIMEOUT");
  Program t;
  t.add(isa::branch(isa::kQubit, 40, false, false, 0));
  b.load(t);
  b.start();
  b.wait_stopped(length + 100, "the timeout");
  expect_halt_at(b, kCauseTimeout, length + 1, 0, "long timeout");
  b.write_ok(kRegTimeout, 0, "TIMEOUT");
  b.check_end("end");
}

// counter clears and status writes meeting their events

void test_counter_clear(Bench& b) {
  b.write_ok(kRegIrqEnable, kIrqDrop, "IRQ_ENABLE");
  Program p;
  p.add(isa::event(3, 0x4, 0x04, 10));
  p.add(isa::event(0, 0x1, 0x01, 40));
  p.add(isa::event(1, 0x2, 0x02, 50));
  p.add(isa::event(2, 0x3, 0x03, 50));
  p.add(isa::halt());
  b.load(p);
  bit_beat(b, b.now() + 2, 5, true);
  b.run(6);
  b.expect(counter(b, kCntIqDrop) == 1, "CNT_IQ_DROP before the clears");

  // a clear after the event of time 50 loses it, one in the cycle of time 100 keeps it
  uint64_t s = b.start();
  std::vector<uint64_t> written;
  ApbAccess clear;
  clear.write = true;
  clear.addr = kRegCtrl;
  clear.data = kCtrlCounterClear;
  clear.done = [&](uint32_t, bool, uint64_t cycle) { written.push_back(cycle); };
  clear.at = b.cycle_of(50);
  b.apb.push(clear);
  clear.at = b.cycle_of(100) - 1;
  b.apb.push(clear);

  // a read in the cycle of an increment returns the value before it
  ApbAccess read;
  read.addr = kRegCounters + 4 * kCntEvents;
  read.at = b.cycle_of(150);
  uint32_t during = 0xFFFFFFFF;
  read.done = [&](uint32_t value, bool, uint64_t) { during = value; };
  b.apb.push(read);
  b.wait_stopped(400, "the events");
  b.run(4);
  b.expect(written.size() == 2 && written[0] == b.cycle_of(50) + 1 &&
               written[1] == b.cycle_of(100),
           "COUNTER_CLEAR writes not in the cycles planned");
  b.expect(during == 1, "CNT_EVENTS read in the cycle of its increment: " +
                            std::to_string(during) + ", expected 1");
  b.expect(counter(b, kCntEvents) == 2, "CNT_EVENTS after the clears");
  b.expect(counter(b, kCntIqDrop) == 0, "CNT_IQ_DROP after COUNTER_CLEAR");

  // DROP set and written 1 in one cycle stays set
  ApbAccess status;
  status.write = true;
  status.addr = kRegIrqStatus;
  status.data = kIrqDrop;
  b.write_ok(kRegIrqStatus, 0xFF, "IRQ_STATUS");
  status.at = b.now() + 4;
  b.apb.push(status);
  bit_beat(b, status.at, 5, true);
  b.run(10);
  b.expect(b.read(kRegIrqStatus) & kIrqDrop, "IRQ_STATUS.DROP cleared by a write in its set cycle");
  b.expect(b.last_out.irq, "irq low with DROP set and enabled");
  b.write_ok(kRegIrqStatus, kIrqDrop, "IRQ_STATUS");
  b.expect((b.read(kRegIrqStatus) & kIrqDrop) == 0, "IRQ_STATUS.DROP not cleared");
  b.run(2);
  b.expect(!b.last_out.irq, "irq high with IRQ_STATUS clear");
  b.check_end("end");
}

// reset with beats, rounds and records in flight

void test_reset_in_flight(Bench& b) {
  for (int q = 0; q < kQubits; ++q) b.set_table(q, 1, 0, 0);
  Program p;
  p.add(isa::wait(50));
  p.add(isa::set(0, 30));
  uint16_t top = p.add(isa::event(0, 1, 1, 10));
  p.add(isa::round(true, true, false, true, 200));
  p.add(isa::event(1, 2, 2, 10));
  p.add(isa::loop(0, top));
  p.add(isa::halt());
  b.load(p);
  int runs = static_cast<int>(b.test.integer("runs", 3));
  for (int run = 0; run < runs; ++run) {
    b.set_ctrl(kCtrlReadoutEn);
    uint64_t s = b.start();
    for (int k = 0; k < 800; ++k) {
      bit_beat(b, s + 20 + k + b.rng.below(3), static_cast<int>(b.rng.below(kQubits)),
               b.rng.chance(0.5));
    }
    for (int k = 0; k < 10; ++k) {
      Record r;
      r.rounds = static_cast<int>(b.rng.below(3));
      r.failed = b.rng.chance(0.1);
      for (int f = 0; f < 5; ++f) set_bit(r.flips, static_cast<int>(b.rng.below(kDataQubits)));
      b.record(static_cast<int>(b.rng.below(2)), s + 30 + 40 * k, r);
    }
    b.sinks[0].set_ready_chance(0.5);
    b.sinks[1].set_ready_chance(0.3);
    b.run(300 + b.rng.below(500));
    b.reset(1 + static_cast<int>(b.rng.below(4)));
    b.iq_source.clear();
    b.records[0].clear();
    b.records[1].clear();
    b.expect(b.model.state() == 0, "core not stopped after reset");
    size_t first = b.events.size();
    b.run(100);
    b.expect(b.events.size() == first, "events after reset");
  }
  b.sinks[0].set_ready_chance(1.0);
  b.sinks[1].set_ready_chance(1.0);
  b.set_ctrl(kCtrlReadoutEn);
  b.start();
  b.wait_stopped(20000, "the run after reset");
  b.expect_halt(kCauseHalt, "run after reset");
  b.check_end("end");
}

// random programs and traffic

void test_random(Bench& b) {
  int runs = static_cast<int>(b.test.integer("runs", 4));
  double density = b.test.real("iq", 0.05);
  double ready = b.test.real("ready", 0.9);
  for (int q = 0; q < kQubits; ++q) {
    if (b.rng.chance(0.8)) {
      b.set_table(q, 1, 0, 0);
    } else {
      b.set_table(q, static_cast<int16_t>(b.rng.next()), static_cast<int16_t>(b.rng.next()),
                  static_cast<int32_t>(b.rng.next()));
    }
  }
  b.write_ok(kRegIrqEnable, static_cast<uint32_t>(b.rng.below(256)), "IRQ_ENABLE");
  for (int run = 0; run < runs; ++run) {
    rfs::ProgenOptions options;
    options.length = static_cast<int>(b.test.integer("length", 200));
    options.event_weight = static_cast<int>(b.rng.range(10, 60));
    options.max_delay = static_cast<int>(b.rng.range(2, 40));
    options.frame_conditions = b.rng.chance(0.5);
    options.late_events = b.rng.chance(0.2) ? 1 : 0;
    options.illegal = b.rng.chance(0.1) ? 1 : 0;
    rfs::ProgenResult gen = rfs::generate_program(b.rng.next(), options);
    if (gen.words.empty()) throw Failure("the program generator gave no program");
    Program p;
    p.words = gen.words;
    b.load(p);
    for (int g = 0; g < 4; ++g) {
      QubitSet bits{};
      for (int q = 0; q < kQubits; ++q) set_bit(bits, q, gen.group_masks[g][q]);
      b.set_group(g, bits);
    }
    b.write_ok(kRegTimeout, static_cast<uint32_t>(b.rng.range(0, 1) ? 4000 : 0), "TIMEOUT");
    b.set_ctrl(b.rng.chance(0.2) ? kCtrlReadoutEn | kCtrlArm : kCtrlReadoutEn);
    for (int t = 0; t < 2; ++t) {
      b.sinks[t].set_ready_chance(ready);
      b.sinks[t].set_stalls(b.test.real("stall", 0.001), 2000);
    }
    uint64_t s = b.start();
    uint64_t span = static_cast<uint64_t>(b.test.integer("span", 20000));
    for (uint64_t c = s + 2; c < s + span; ++c) {
      if (!b.rng.chance(density)) continue;
      int q;
      if (!gen.qubits.empty() && b.rng.chance(0.5)) {
        q = gen.qubits[b.rng.below(gen.qubits.size())];
      } else if (b.rng.chance(0.02)) {
        q = static_cast<int>(kQubits + b.rng.below(1000));
      } else {
        q = static_cast<int>(b.rng.below(kQubits));
      }
      b.iq(c, q, static_cast<int16_t>(b.rng.next()), static_cast<int16_t>(b.rng.next()));
    }
    for (uint64_t c = s + 50; c < s + span; c += 200 + b.rng.below(2000)) {
      Record r;
      r.rounds = static_cast<int>(b.rng.below(4));
      r.failed = b.rng.chance(0.05);
      r.last = b.rng.chance(0.05);
      for (int f = 0; f < 6; ++f) set_bit(r.flips, static_cast<int>(b.rng.below(kDataQubits)));
      b.record(static_cast<int>(b.rng.below(2)), c, r);
    }
    if (gen.waits_trigger || gen.reads_trigger) {
      for (uint64_t c = s + 100; c < s + span; c += 100 + b.rng.below(1500)) {
        b.trig(c, c + 1 + b.rng.below(20));
      }
    }

    // register traffic while the run goes on
    uint64_t end = s + span;
    while (b.now() < end && b.model.state() != 0) {
      int pick = static_cast<int>(b.rng.below(10));
      if (pick < 5) {
        b.read(static_cast<uint16_t>(kRegCounters + 4 * b.rng.below(kCounters)));
      } else if (pick == 5) {
        b.read(kRegStatus);
      } else if (pick == 6) {
        bool error = false;
        b.write(static_cast<uint16_t>(kRegProgram + 4 * b.rng.below(8192)),
                static_cast<uint32_t>(b.rng.next()), 0xF, &error);
        b.expect(error || b.model.state() == 0, "program write while running accepted");
      } else if (pick == 7) {
        bool error = false;
        b.write(static_cast<uint16_t>(kRegTable + 4 * b.rng.below(2 * kQubits)),
                static_cast<uint32_t>(b.rng.next()), 0xF, &error);
        b.expect(error, "table write with readout enabled accepted");
      } else if (pick == 8) {
        b.read(static_cast<uint16_t>(kRegFrameX + 4 * b.rng.below(16)));
      }
      b.run(b.rng.below(200));
    }
    b.trig_windows.clear();
    b.set_ctrl(kCtrlReadoutEn);
    if (b.model.state() != 0) b.write_ok(kRegCtrl, b.ctrl_stored | kCtrlStop, "STOP");
    b.run(200);
    b.iq_source.clear();
    b.records[0].clear();
    b.records[1].clear();
    b.set_ctrl(0);
    if (b.rng.chance(0.3)) b.write_ok(kRegCtrl, kCtrlFrameClear | kCtrlClearErrors, "CTRL");
    b.check_end("run " + std::to_string(run));
  }
}

// the standard round program

struct RoundProgram {
  Program program;
  std::vector<EventSeen> layer;  // events of one round, cycle holds the time within it
  uint64_t readout = 200;        // time of the readout layer within a round
};

RoundProgram standard_round(int rounds) {
  RoundProgram r;
  Program& p = r.program;
  p.add(isa::set(0, static_cast<uint16_t>(rounds)));
  p.add(isa::wait(100));
  uint16_t top = p.here();
  const uint16_t layer_gap[6] = {0, 40, 40, 40, 40, 40};
  uint64_t time = 0;
  for (int layer = 0; layer < 6; ++layer) {
    time += layer_gap[layer];
    for (int port = 0; port < kPorts; ++port) {
      uint32_t mask;
      if (layer == 0) {
        mask = 1u << (port % 32);
      } else if (layer < 5) {
        mask = (3u << ((2 * port + layer) % 31));
      } else {
        mask = 0x80000000u | port;
      }
      uint8_t code = static_cast<uint8_t>(0x10 * (layer + 1) + port);
      p.add(isa::event(port, mask, code, port == 0 ? layer_gap[layer] : 0));
      r.layer.push_back({time, port, mask, code});
    }
  }
  p.add(isa::round(true, true, false, false, 290));
  p.add(isa::wait(85));
  p.add(isa::loop(0, top));
  p.add(isa::halt());
  return r;
}

void test_round_program(Bench& b) {
  const int rounds = static_cast<int>(b.test.integer("rounds", 50));
  const uint64_t latency = static_cast<uint64_t>(b.test.integer("readout_latency", 100));
  const uint64_t period = 575;
  rfs::IqSampler sampler(b.rng.next());
  for (int q = kXBase; q < kQubits; ++q) {
    rfs::IqParams params;
    params.mean_i[0] = -6000;
    params.mean_i[1] = 6000;
    params.mean_q[0] = 2000;
    params.mean_q[1] = -2000;
    params.sigma = 1500;
    sampler.set_params(q, params);
    int16_t wi, wq;
    int32_t th;
    sampler.table_entry(q, &wi, &wq, &th);
    b.set_table(q, wi, wq, th);
  }
  RoundProgram r = standard_round(rounds);
  b.load(r.program);
  b.set_ctrl(kCtrlReadoutEn);
  size_t first = b.events.size();
  b.start();
  b.events.reserve(first + static_cast<size_t>(rounds) * 96 + 16);

  std::vector<std::vector<bool>> states(static_cast<size_t>(rounds));
  std::vector<EventSeen> want;
  size_t base[2] = {b.sinks[0].taken.size(), b.sinks[1].taken.size()};
  std::vector<uint64_t> last_of_round[2];
  for (int k = 0; k < rounds; ++k) {
    uint64_t round_start = 100 + period * k;
    for (const auto& e : r.layer) {
      want.push_back({b.cycle_of(round_start + e.cycle), e.port, e.mask, e.code});
    }
    states[k].resize(2 * kChecks);
    uint64_t t = b.cycle_of(round_start + r.readout) + latency;
    for (int c = 0; c < 2 * kChecks; ++c) {
      bool state = b.rng.chance(0.3);
      states[k][c] = state;
      int16_t i, q;
      sampler.draw(kXBase + c, state, &i, &q);
      b.iq(t + c, kXBase + c, i, q);
    }
    last_of_round[0].push_back(t + kChecks - 1);
    last_of_round[1].push_back(t + 2 * kChecks - 1);
  }
  b.wait_stopped(static_cast<uint64_t>(rounds + 2) * period + 2000, "the round program");
  b.expect_events(want, first);
  uint64_t max_latency[2] = {0, 0};
  for (int t = 0; t < 2; ++t) {
    const auto& beats = b.sinks[t].taken;
    b.expect(beats.size() - base[t] == static_cast<size_t>(rounds),
             std::to_string(beats.size() - base[t]) + " round beats of type " +
                 std::to_string(t));
    for (size_t k = 0; k < last_of_round[t].size() && base[t] + k < beats.size(); ++k) {
      const RoundBeat& beat = beats[base[t] + k];
      if (beat.index() != k) b.expect(false, "round index " + std::to_string(beat.index()));
      max_latency[t] = std::max(max_latency[t], beat.valid_from - last_of_round[t][k]);
    }
  }
  uint32_t late = counter(b, kCntLate);
  uint32_t missing = counter(b, kCntMissing);
  b.expect(missing == 0, "CNT_MISSING " + std::to_string(missing));
  b.target("event_late_count", late, 0);
  b.target("round_latency_x", static_cast<double>(max_latency[0]), 8);
  b.target("round_latency_z", static_cast<double>(max_latency[1]), 8);
  b.target("iq_tready_low_outside_reset", static_cast<double>(b.iq_ready_low), 0);
  b.expect_halt(kCauseHalt, "round program");
  b.check_end("end");
}

Register straight_events("straight_events", test_straight_events);
Register loops("loops", test_loops);
Register branches("branches", test_branches);
Register event_lead("event_lead", test_event_lead);
Register stalls("stalls", test_stalls);
Register illegal("illegal", test_illegal);
Register halt_drain("halt_drain", test_halt_drain);
Register stop_mid_run("stop_mid_run", test_stop_mid_run);
Register reset_mid_run("reset_mid_run", test_reset_mid_run);
Register discrimination("discrimination", test_discrimination);
Register active_reset("active_reset", test_active_reset);
Register rounds("rounds", test_rounds);
Register decoder_stall("decoder_stall", test_decoder_stall);
Register records("records", test_records);
Register frame_clear_record("frame_clear_record", test_frame_clear_record);
Register long_timeout("long_timeout", test_long_timeout);
Register counter_clear("counter_clear", test_counter_clear);
Register reset_in_flight("reset_in_flight", test_reset_in_flight);
Register random("random", test_random);
Register round_program("round_program", test_round_program);

}  // namespace
}  // namespace rfs_top

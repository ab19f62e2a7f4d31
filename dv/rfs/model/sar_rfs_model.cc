#include "sar_rfs_model.h"

#include <algorithm>
#include <array>
#include <bitset>
#include <deque>
#include <vector>

#include "sar_rfs_isa.h"
#include "sar_rfs_map.h"

namespace rfs {

namespace {

constexpr int kQubits = 337;
constexpr int kDataQubits = 169;
constexpr int kChecks = 84;
constexpr int kCheckBase[2] = {169, 253};
constexpr int kPorts = 16;
constexpr int kPortDepth = 8;
constexpr int kProgramDepth = 4096;
constexpr int kRegisters = 8;
constexpr uint64_t kLead = 4;
constexpr uint64_t kHorizon = 16384;
constexpr int kResultLatency = 6;
constexpr int kPendingDepth = 4;
constexpr size_t kRoundQueueDepth = 16;
constexpr int kGroups = 4;
constexpr int kGroupWords = 11;
constexpr uint64_t kTimerMask = (uint64_t(1) << 48) - 1;

using namespace regs;

using Checks = std::bitset<kChecks>;
using DataBits = std::bitset<kDataQubits>;
using QubitBits = std::bitset<kQubits>;

uint64_t bits_of(uint64_t word, int lsb, int width) {
  return (word >> lsb) & ((uint64_t(1) << width) - 1);
}

bool bit_of(const uint32_t* words, int bit) { return (words[bit / 32] >> (bit % 32)) & 1u; }

// decoder data qubit 13r + c lands on patch qubit 13c + 12 - r
int turn(int qubit) { return (qubit % 13) * 13 + 12 - qubit / 13; }

// patch data qubits of each check, X type in the decoder's orientation, Z type turned
struct Lattice {
  std::array<std::vector<int>, kChecks> data[2];

  Lattice() {
    for (int check = 0; check < kChecks; ++check) {
      int row = check / 6;
      int col = 2 * (check % 6) + 1 + (row % 2);
      for (int r = row - 1; r <= row; ++r) {
        for (int c = col - 1; c <= col; ++c) {
          if (r < 0 || r > 12 || c < 0 || c > 12) continue;
          data[kTypeX][check].push_back(13 * r + c);
          data[kTypeZ][check].push_back(turn(13 * r + c));
        }
      }
    }
  }
};

const Lattice& lattice() {
  static const Lattice instance;
  return instance;
}

struct Event {
  uint64_t time;
  uint32_t mask;
  uint8_t code;
};

struct Pending {
  uint64_t deadline;
  bool final_round;
  bool from_data;
};

struct Beat {
  Checks bits;
  bool final_round;
  uint32_t index;
};

struct IqBeat {
  uint64_t taken;
  bool dropped;
  int qubit;
  bool bit;
};

struct ApbResult {
  bool error;
  uint32_t data;
  uint32_t mask;
};

// what the core did in one cycle
struct Issue {
  bool halt = false;
  int cause = kCauseNone;
  uint32_t halt_pc = 0;
  bool enqueue = false;
  int port = 0;
  Event event{};
  bool round = false;
  bool round_types[2] = {false, false};
  Pending pending{};
  bool frame_clear = false;
  bool consume_qubit = false;
  int consume_qubit_index = 0;
  bool consume_group = false;
  int consume_group_index = 0;
  bool late = false;
};

}  // namespace

struct Model::State {
  uint64_t cycle = 0;

  // storage kept through reset
  std::vector<uint64_t> program = std::vector<uint64_t>(kProgramDepth, 0);
  std::array<uint32_t, kQubits> weights{};
  std::array<uint32_t, kQubits> thresholds{};

  // control and status
  bool arm = false;
  bool readout_en = false;
  uint32_t entry = 0;
  uint32_t timeout = 0;
  uint8_t irq_enable = 0;
  uint8_t irq_status = 0;
  bool irq = false;
  bool done_next = false;
  bool stop_pending = false;
  std::array<uint32_t, kCounters> counters{};
  std::array<uint64_t, kCounters> counter_steps{};
  bool trig_last = false;
  bool apb_wait = false;
  ApbResult apb_held{};

  // core
  int state = kStateStopped;
  int cause = kCauseNone;
  uint32_t halt_pc = 0;
  uint64_t halt_time = 0;
  uint64_t timer = 0;
  uint32_t pc = 0;
  uint64_t earliest = 0;
  uint64_t cursor = 0;
  bool asap = false;
  std::array<uint16_t, kRegisters> registers{};
  std::array<bool, kPorts> port_used{};
  std::array<uint64_t, kPorts> port_last{};
  std::array<std::deque<Event>, kPorts> ports;

  // results
  QubitBits result_bits;
  QubitBits fresh;
  std::array<QubitBits, kGroups> groups;
  std::deque<IqBeat> iq_pipe;

  // rounds
  Checks received[2];
  Checks received_bits[2];
  Checks previous[2];
  DataBits data_mask;
  DataBits data_bits;
  uint32_t round_index[2] = {0, 0};
  bool uncounted[2] = {false, false};
  std::deque<Pending> pending[2];
  std::deque<Beat> queue[2];

  // frame
  DataBits frame[2];
  uint32_t sent[2] = {0, 0};
  uint32_t covered[2] = {0, 0};
  bool frame_invalid = false;
  bool frame_current = false;

  void reset();
  Outputs step(const Inputs& in);

  int held(int port) const;
  bool port_event(int port, Event* event) const;
  ApbResult read_register(uint16_t address) const;
  uint32_t status_word() const;
  void core_cycle(Issue* issue);
  bool condition_wait(uint64_t word, bool* ready, bool* value, Issue* issue);
};

void Model::State::reset() {
  arm = false;
  readout_en = false;
  entry = 0;
  timeout = 0;
  irq_enable = 0;
  irq_status = 0;
  irq = false;
  done_next = false;
  stop_pending = false;
  counters.fill(0);
  counter_steps.fill(0);
  trig_last = false;
  apb_wait = false;
  apb_held = {};
  state = kStateStopped;
  cause = kCauseNone;
  halt_pc = 0;
  halt_time = 0;
  timer = 0;
  pc = 0;
  earliest = 0;
  cursor = 0;
  asap = false;
  registers.fill(0);
  port_used.fill(false);
  port_last.fill(0);
  for (auto& port : ports) port.clear();
  result_bits.reset();
  fresh.reset();
  for (auto& group : groups) group.reset();
  iq_pipe.clear();
  for (int type = 0; type < 2; ++type) {
    received[type].reset();
    received_bits[type].reset();
    previous[type].reset();
    round_index[type] = 0;
    uncounted[type] = false;
    pending[type].clear();
    queue[type].clear();
    frame[type].reset();
    sent[type] = 0;
    covered[type] = 0;
  }
  data_mask.reset();
  data_bits.reset();
  frame_invalid = false;
  frame_current = false;
}

int Model::State::held(int port) const {
  int count = 0;
  for (const Event& event : ports[port]) count += event.time > timer;
  return count;
}

bool Model::State::port_event(int port, Event* event) const {
  if (ports[port].empty() || ports[port].front().time != timer) return false;
  *event = ports[port].front();
  return true;
}

uint32_t Model::State::status_word() const {
  uint32_t word = uint32_t(state) | uint32_t(cause) << 4;
  word |= uint32_t(frame_current) << 8 | uint32_t(frame_invalid) << 9;
  word |= (halt_pc & 0x1FFFu) << 16;
  return word;
}

ApbResult Model::State::read_register(uint16_t address) const {
  ApbResult result{false, 0, 0xFFFFFFFFu};
  auto frame_word = [&](int type, int word) {
    uint32_t value = 0;
    for (int b = 0; b < 32; ++b) {
      int qubit = 32 * word + b;
      if (qubit < kDataQubits && frame[type][qubit]) value |= 1u << b;
    }
    return value;
  };
  switch (address) {
    case kRegId: result.data = kIdValue; return result;
    case kRegCtrl:
      result.data = (arm ? kCtrlArm : 0u) | (readout_en ? kCtrlReadoutEn : 0u);
      return result;
    case kRegStatus:
      result.data = status_word();
      if (state != kStateStopped) {
        result.data &= ~0x1FFF0000u;
        result.mask = ~0x1FFF0000u;
      }
      return result;
    case kRegEntry: result.data = entry; return result;
    case kRegTimeout: result.data = timeout; return result;
    case kRegIrqEnable: result.data = irq_enable; return result;
    case kRegIrqStatus: result.data = irq_status; return result;
    case kRegHaltTimeLo: result.data = uint32_t(halt_time); return result;
    case kRegHaltTimeHi: result.data = uint32_t(halt_time >> 32) & 0xFFFFu; return result;
    case kRegSentX: result.data = sent[kTypeX]; return result;
    case kRegCoveredX: result.data = covered[kTypeX]; return result;
    case kRegSentZ: result.data = sent[kTypeZ]; return result;
    case kRegCoveredZ: result.data = covered[kTypeZ]; return result;
    default: break;
  }
  if (address >= kRegCounters && address < kRegCounters + 4 * kCounters) {
    result.data = counters[(address - kRegCounters) / 4];
    return result;
  }
  if (address >= kRegFrameX && address < kRegFrameX + 24) {
    result.data = frame_word(kTypeX, (address - kRegFrameX) / 4);
    return result;
  }
  if (address >= kRegFrameZ && address < kRegFrameZ + 24) {
    result.data = frame_word(kTypeZ, (address - kRegFrameZ) / 4);
    return result;
  }
  result.error = true;
  return result;
}

// returns true while the instruction is a wait; sets ready and value when it can issue
bool Model::State::condition_wait(uint64_t word, bool* ready, bool* value, Issue* issue) {
  int cond = int(bits_of(word, 57, 3));
  int operand = int(bits_of(word, 32, 9));
  int frame_select = int(bits_of(word, 53, 2));
  *ready = true;
  *value = false;
  switch (cond) {
    case isa::kQubit:
      *ready = fresh[operand];
      *value = result_bits[operand];
      issue->consume_qubit = true;
      issue->consume_qubit_index = operand;
      return true;
    case isa::kGroup: {
      const QubitBits& group = groups[operand & 3];
      *ready = (group & fresh) == group;
      bool parity = (group & result_bits).count() & 1;
      if (frame_select != isa::kFrameNone) {
        const DataBits& selected = frame[frame_select == isa::kFrameX ? kTypeX : kTypeZ];
        int frame_parity = 0;
        for (int q = 0; q < kDataQubits; ++q) frame_parity ^= group[q] && selected[q];
        parity ^= frame_parity;
        *ready = *ready && frame_current && !frame_invalid;
      }
      *value = parity;
      issue->consume_group = true;
      issue->consume_group_index = operand & 3;
      return true;
    }
    case isa::kRegister: *value = registers[operand & 7] == 0; return false;
    case isa::kTrigger: *value = trig_last; return false;
    default: *value = true; return false;
  }
}

void Model::State::core_cycle(Issue* issue) {
  if (cycle < earliest) return;

  auto halt = [&](int halt_cause, uint32_t at) {
    issue->halt = true;
    issue->cause = halt_cause;
    issue->halt_pc = at;
  };
  auto advance = [&](bool taken, uint32_t target) {
    if (taken) {
      pc = target;
      earliest = cycle + 3;
    } else {
      pc = pc + 1;
      earliest = cycle + 1;
    }
  };

  if (pc >= kProgramDepth) {
    halt(kCauseAddress, kProgramDepth);
    return;
  }
  uint64_t word = program[pc];
  uint64_t opcode = bits_of(word, 60, 4);
  uint64_t delay = bits_of(word, 0, 16);
  uint64_t plain = (cursor + delay) & kTimerMask;
  uint64_t timed = asap ? std::max(plain, (timer + kLead) & kTimerMask) : plain;

  bool illegal = opcode == 0 || opcode > isa::kHalt;
  if (opcode == isa::kRound && !bits_of(word, 58, 2)) illegal = true;
  if (opcode == isa::kBranch) {
    uint64_t cond = bits_of(word, 57, 3);
    if (cond > isa::kAlways) illegal = true;
    if (cond == isa::kGroup && bits_of(word, 53, 2) == 3) illegal = true;
    if (cond == isa::kQubit && bits_of(word, 32, 9) >= kQubits) illegal = true;
  }
  if (illegal) {
    halt(kCauseIllegal, pc);
    return;
  }

  // the cycles of a wait count from its earliest issue cycle
  auto wait_halts = [&](bool frame_wait) {
    if (timeout != 0 && cycle - earliest >= timeout) {
      halt(kCauseTimeout, pc);
      return true;
    }
    if (frame_wait && frame_invalid) {
      halt(kCauseFrame, pc);
      return true;
    }
    return false;
  };

  switch (opcode) {
    case isa::kEvent: {
      int port = int(bits_of(word, 56, 4));
      if (held(port) >= kPortDepth || timed > timer + kHorizon) return;
      if (timed < timer + kLead || (port_used[port] && port_last[port] == timed)) {
        halt(kCauseLate, pc);
        issue->late = true;
        return;
      }
      issue->enqueue = true;
      issue->port = port;
      issue->event = {timed, uint32_t(bits_of(word, 16, 32)), uint8_t(bits_of(word, 48, 8))};
      port_used[port] = true;
      port_last[port] = timed;
      cursor = timed;
      asap = false;
      advance(false, 0);
      return;
    }
    case isa::kWait:
      cursor = (cursor + bits_of(word, 0, 32)) & kTimerMask;
      advance(false, 0);
      return;
    case isa::kRound: {
      bool types[2] = {bool(bits_of(word, 59, 1)), bool(bits_of(word, 58, 1))};
      for (int type = 0; type < 2; ++type) {
        if (types[type] && pending[type].size() >= size_t(kPendingDepth)) return;
      }
      if (timed > timer + kHorizon) return;
      if (timed < timer + kLead) {
        halt(kCauseLate, pc);
        issue->late = true;
        return;
      }
      issue->round = true;
      issue->round_types[kTypeX] = types[kTypeX];
      issue->round_types[kTypeZ] = types[kTypeZ];
      issue->pending = {timed, bool(bits_of(word, 57, 1)), bool(bits_of(word, 56, 1))};
      cursor = timed;
      asap = false;
      advance(false, 0);
      return;
    }
    case isa::kBranch: {
      bool ready = true;
      bool value = false;
      Issue probe;
      bool is_wait = condition_wait(word, &ready, &value, &probe);
      bool frame_wait = bits_of(word, 57, 3) == isa::kGroup && bits_of(word, 53, 2) != 0;
      if (is_wait && wait_halts(frame_wait)) return;
      if (!ready) return;
      issue->consume_qubit = probe.consume_qubit;
      issue->consume_qubit_index = probe.consume_qubit_index;
      issue->consume_group = probe.consume_group;
      issue->consume_group_index = probe.consume_group_index;
      cursor = plain;
      if (bits_of(word, 55, 1)) asap = true;
      advance(value != bool(bits_of(word, 56, 1)), uint32_t(bits_of(word, 16, 12)));
      return;
    }
    case isa::kSet:
      registers[bits_of(word, 56, 3)] = uint16_t(bits_of(word, 16, 16));
      cursor = plain;
      advance(false, 0);
      return;
    case isa::kLoop: {
      uint16_t& reg = registers[bits_of(word, 56, 3)];
      reg = uint16_t(reg - 1);
      cursor = plain;
      advance(reg != 0, uint32_t(bits_of(word, 16, 12)));
      return;
    }
    case isa::kSync: {
      bool frame_source = bits_of(word, 59, 1);
      if (wait_halts(frame_source)) return;
      if (frame_source ? !frame_current : !trig_last) return;
      cursor = plain;
      if (bits_of(word, 55, 1)) asap = true;
      advance(false, 0);
      return;
    }
    case isa::kFrameClear:
      issue->frame_clear = true;
      cursor = plain;
      advance(false, 0);
      return;
    default:
      halt(kCauseHalt, pc);
      return;
  }
}

Outputs Model::State::step(const Inputs& in) {
  Outputs out;
  if (!in.rst_n) {
    reset();
    ++cycle;
    return out;
  }

  // outputs of the cycle
  out.iq_ready = true;
  out.rec_ready[kTypeX] = true;
  out.rec_ready[kTypeZ] = true;
  for (int type = 0; type < 2; ++type) {
    if (queue[type].empty()) continue;
    const Beat& beat = queue[type].front();
    out.syn_valid[type] = true;
    for (int c = 0; c < kChecks; ++c) {
      if (beat.bits[c]) out.syn_data[type][c / 32] |= 1u << (c % 32);
    }
    out.syn_data[type][2] |= uint32_t(beat.final_round) << 20;
    out.syn_data[type][3] = beat.index;
  }
  int events_out = 0;
  for (int port = 0; port < kPorts; ++port) {
    Event event;
    if (!port_event(port, &event)) continue;
    out.ev_valid |= uint16_t(1u << port);
    out.ev_mask[port] = event.mask;
    out.ev_code[port] = event.code;
    ++events_out;
  }
  out.irq = irq;

  int state_now = state;
  bool current_next = sent[kTypeX] == covered[kTypeX] && sent[kTypeZ] == covered[kTypeZ];
  std::array<uint64_t, kCounters> increments{};
  increments[kCntEvents] = events_out;
  uint8_t irq_set = 0;
  if (done_next) {
    irq_set |= kIrqDone;
    done_next = false;
  }

  // APB
  bool access = in.psel && in.penable;
  bool apb_start = false;
  bool apb_stop = false;
  bool apb_frame_clear = false;
  bool apb_counter_clear = false;
  bool apb_clear_errors = false;
  uint8_t irq_clear = 0;
  bool write_ctrl = false;
  uint8_t ctrl_byte = 0;
  bool write_entry = false;
  bool write_timeout = false;
  bool write_enable = false;
  uint16_t address = in.paddr & 0xFFFC;
  uint32_t byte_mask = 0;
  for (int b = 0; b < 4; ++b) {
    if ((in.pstrb >> b) & 1) byte_mask |= 0xFFu << (8 * b);
  }
  bool program_window = address >= kRegProgram;
  bool table_window = address >= kRegTable && address < kRegTable + 8 * kQubits;
  bool group_window = false;
  int group_index = 0;
  int group_word = 0;
  if (address >= kRegGroup && address < kRegGroup + 0x40 * kGroups) {
    group_index = (address - kRegGroup) / 0x40;
    group_word = ((address - kRegGroup) % 0x40) / 4;
    group_window = group_word < kGroupWords;
  }
  if (!access) apb_wait = false;
  if (access && apb_wait) {
    out.pready = true;
    out.pslverr = apb_held.error;
    out.prdata = apb_held.data;
    out.prdata_mask = apb_held.mask;
    apb_wait = false;
  } else if (access && !in.pwrite) {
    ApbResult result{false, 0, 0xFFFFFFFFu};
    bool delayed = program_window || table_window;
    if (program_window) {
      int instr = (address - kRegProgram) / 8;
      if (state != kStateStopped) result.error = true;
      else result.data = uint32_t(program[instr] >> (address & 4 ? 32 : 0));
    } else if (table_window) {
      int qubit = (address - kRegTable) / 8;
      if (readout_en) result.error = true;
      else result.data = address & 4 ? thresholds[qubit] : weights[qubit];
    } else if (group_window) {
      if (state != kStateStopped) {
        result.error = true;
      } else {
        for (int b = 0; b < 32; ++b) {
          int qubit = 32 * group_word + b;
          if (qubit < kQubits && groups[group_index][qubit]) result.data |= 1u << b;
        }
      }
    } else {
      result = read_register(address);
    }
    if (result.error) result.data = 0;
    if (delayed) {
      apb_wait = true;
      apb_held = result;
    } else {
      out.pready = true;
      out.pslverr = result.error;
      out.prdata = result.data;
      out.prdata_mask = result.mask;
    }
  } else if (access) {
    bool error = false;
    out.pready = true;
    if (program_window) {
      if (state != kStateStopped || in.pstrb != 0xF) {
        error = true;
      } else {
        uint64_t& instr = program[(address - kRegProgram) / 8];
        if (address & 4) instr = (instr & 0xFFFFFFFFull) | uint64_t(in.pwdata) << 32;
        else instr = (instr & ~0xFFFFFFFFull) | in.pwdata;
      }
    } else if (table_window) {
      if (readout_en || in.pstrb != 0xF) {
        error = true;
      } else {
        int qubit = (address - kRegTable) / 8;
        (address & 4 ? thresholds[qubit] : weights[qubit]) = in.pwdata;
      }
    } else if (group_window) {
      if (state != kStateStopped || in.pstrb != 0xF) {
        error = true;
      } else {
        for (int b = 0; b < 32; ++b) {
          int qubit = 32 * group_word + b;
          if (qubit < kQubits) groups[group_index][qubit] = (in.pwdata >> b) & 1;
        }
      }
    } else {
      uint32_t data = in.pwdata & byte_mask;
      switch (address) {
        case kRegCtrl: {
          bool start = (data & kCtrlStart) != 0;
          bool stop = (data & kCtrlStop) != 0;
          if (start && (stop || state != kStateStopped)) {
            error = true;
            break;
          }
          write_ctrl = in.pstrb & 1;
          ctrl_byte = uint8_t(in.pwdata);
          apb_start = start;
          apb_stop = stop;
          apb_clear_errors = (data & kCtrlClearErrors) != 0;
          apb_frame_clear = (data & kCtrlFrameClear) != 0;
          apb_counter_clear = (data & kCtrlCounterClear) != 0;
          break;
        }
        case kRegEntry: write_entry = true; break;
        case kRegTimeout: write_timeout = true; break;
        case kRegIrqEnable: write_enable = true; break;
        case kRegIrqStatus: irq_clear = uint8_t(data); break;
        default: error = true; break;
      }
    }
    out.pslverr = error;
  }

  // core: start, stop and issue
  bool start = (apb_start || (trig_last && arm)) && state == kStateStopped;
  // the program window holds the memory in the first cycle of a read and in a write that is
  // carried out
  bool window_busy = access && program_window &&
                     (in.pwrite ? state == kStateStopped && in.pstrb == 0xF : out.prdata_mask == 0);
  Issue issue;
  // a stop acts in the cycle after its write
  bool stop_now = stop_pending;
  stop_pending = apb_stop && state != kStateStopped;
  if (stop_now && state != kStateStopped) {
    issue.halt = true;
    issue.cause = kCauseStop;
    issue.halt_pc = pc;
  } else if (state == kStateRunning) {
    core_cycle(&issue);
  }
  if (issue.late) increments[kCntLate] = 1;

  // round closes, from the lists and masks of this cycle
  bool data_cleared = false;
  bool received_cleared[2] = {false, false};
  bool overrun[2] = {false, false};
  bool counted[2] = {false, false};
  std::vector<Beat> closed[2];
  uint64_t missing = 0;
  for (int type = 0; type < 2; ++type) {
    if (pending[type].empty()) continue;
    const Pending& head = pending[type].front();
    bool complete = head.from_data ? data_mask.all() : received[type].all();
    if (!complete && timer < head.deadline) continue;
    Beat beat;
    beat.final_round = head.final_round;
    beat.index = round_index[type];
    if (head.from_data) {
      for (int check = 0; check < kChecks; ++check) {
        bool parity = false;
        for (int qubit : lattice().data[type][check]) parity ^= data_mask[qubit] && data_bits[qubit];
        beat.bits[check] = parity;
      }
      missing += kDataQubits - data_mask.count();
      data_cleared = true;
    } else {
      beat.bits = (received_bits[type] & received[type]) | (previous[type] & ~received[type]);
      missing += kChecks - received[type].count();
      received_cleared[type] = true;
    }
    overrun[type] = queue[type].size() >= kRoundQueueDepth;
    counted[type] = !overrun[type] && !uncounted[type];
    closed[type].push_back(beat);
    pending[type].pop_front();
  }
  increments[kCntMissing] = missing;
  if (missing) irq_set |= kIrqMissing;

  // round beats taken
  bool taken[2] = {false, false};
  for (int type = 0; type < 2; ++type) {
    taken[type] = out.syn_valid[type] && in.syn_ready[type];
    if (taken[type]) increments[type == kTypeX ? kCntRoundsX : kCntRoundsZ] = 1;
  }

  // drain, before the lists of this cycle change
  bool idle = pending[kTypeX].size() + closed[kTypeX].size() == 0 &&
              pending[kTypeZ].size() + closed[kTypeZ].size() == 0;
  for (int port = 0; port < kPorts && idle; ++port) idle = held(port) == 0;

  // queues and round state
  for (int type = 0; type < 2; ++type) {
    if (taken[type]) queue[type].pop_front();
    if (closed[type].empty()) continue;
    Beat& beat = closed[type].front();
    if (overrun[type]) {
      increments[kCntOverrun] += 1;
      irq_set |= kIrqOverrun | kIrqInvalid;
    } else {
      queue[type].push_back(beat);
    }
    if (counted[type]) sent[type] += 1;
    if (beat.final_round) {
      round_index[type] = 0;
      previous[type].reset();
      uncounted[type] = false;
    } else {
      round_index[type] += 1;
      previous[type] = beat.bits;
      if (overrun[type]) uncounted[type] = true;
    }
  }

  // events leave at their time, and a flush drops the rest
  for (int port = 0; port < kPorts; ++port) {
    if (!ports[port].empty() && ports[port].front().time == timer) ports[port].pop_front();
  }
  if (issue.enqueue) ports[issue.port].push_back(issue.event);
  if (issue.round) {
    for (int type = 0; type < 2; ++type) {
      if (issue.round_types[type]) pending[type].push_back(issue.pending);
    }
  }

  // halts
  if (issue.halt) {
    cause = issue.cause;
    halt_pc = issue.halt_pc;
    halt_time = timer;
    if (issue.cause == kCauseHalt) {
      state = idle ? kStateStopped : kStateDraining;
      if (idle) done_next = true;
    } else {
      state = kStateStopped;
      for (auto& port : ports) port.clear();
      pending[kTypeX].clear();
      pending[kTypeZ].clear();
      if (issue.cause != kCauseStop) irq_set |= kIrqError;
    }
  } else if (state == kStateDraining && idle) {
    state = kStateStopped;
    done_next = true;
  }
  if (state_now != kStateStopped) timer = (timer + 1) & kTimerMask;

  // start
  if (start) {
    state = kStateRunning;
    timer = 0;
    pc = entry & 0xFFF;
    // a program-window read that starts with the run holds the first fetch for one cycle
    earliest = cycle + (window_busy ? 3 : 2);
    cursor = 0;
    asap = false;
    cause = kCauseNone;
    port_used.fill(false);
    for (int type = 0; type < 2; ++type) {
      received[type].reset();
      received_bits[type].reset();
      previous[type].reset();
      round_index[type] = 0;
      uncounted[type] = false;
    }
    data_mask.reset();
    data_bits.reset();
  }

  // result store and open rounds
  if (issue.consume_qubit) fresh[issue.consume_qubit_index] = false;
  if (issue.consume_group) fresh &= ~groups[issue.consume_group_index];
  if (start) fresh.reset();
  for (int type = 0; type < 2; ++type) {
    if (received_cleared[type] || start) {
      received[type].reset();
      received_bits[type].reset();
    }
  }
  if (data_cleared || start) {
    data_mask.reset();
    data_bits.reset();
  }
  while (!iq_pipe.empty() && iq_pipe.front().taken + kResultLatency - 1 <= cycle) {
    IqBeat beat = iq_pipe.front();
    iq_pipe.pop_front();
    if (beat.dropped) continue;
    result_bits[beat.qubit] = beat.bit;
    fresh[beat.qubit] = true;
    bool duplicate = false;
    if (beat.qubit < kDataQubits) {
      duplicate = data_mask[beat.qubit];
      data_mask[beat.qubit] = true;
      data_bits[beat.qubit] = beat.bit;
    } else {
      int type = beat.qubit < kCheckBase[kTypeZ] ? kTypeX : kTypeZ;
      int check = beat.qubit - kCheckBase[type];
      duplicate = received[type][check];
      received[type][check] = true;
      received_bits[type][check] = beat.bit;
    }
    if (duplicate) {
      increments[kCntDuplicate] += 1;
      irq_set |= kIrqDuplicate;
    }
  }

  // beats counted the cycle after they are taken
  for (const IqBeat& beat : iq_pipe) {
    if (beat.taken + 1 != cycle) continue;
    increments[beat.dropped ? kCntIqDrop : kCntIq] += 1;
    if (beat.dropped) irq_set |= kIrqDrop;
  }
  if (in.iq_valid) {
    IqBeat beat{cycle, false, int(in.iq_data & 0xFFFF), false};
    beat.dropped = !readout_en || beat.qubit >= kQubits;
    if (!beat.dropped) {
      int64_t weight_i = int16_t(weights[beat.qubit] & 0xFFFF);
      int64_t weight_q = int16_t(weights[beat.qubit] >> 16);
      int64_t sample_i = int16_t(in.iq_data >> 32);
      int64_t sample_q = int16_t(in.iq_data >> 48);
      beat.bit = weight_i * sample_i + weight_q * sample_q >= int64_t(int32_t(thresholds[beat.qubit]));
    }
    iq_pipe.push_back(beat);
  }

  // frame: a clear comes first, then records and overruns
  bool frame_clear = issue.frame_clear || apb_frame_clear;
  if (frame_clear) {
    frame[kTypeX].reset();
    frame[kTypeZ].reset();
    frame_invalid = false;
    covered[kTypeX] = sent[kTypeX];
    covered[kTypeZ] = sent[kTypeZ];
  }
  for (int type = 0; type < 2; ++type) {
    if (!in.rec_valid[type]) continue;
    const uint32_t* record = in.rec_data[type];
    for (int q = 0; q < kDataQubits; ++q) {
      if (!bit_of(record, q)) continue;
      if (type == kTypeX) frame[kTypeZ].flip(q);
      else frame[kTypeX].flip(turn(q));
    }
    covered[type] += uint32_t(bits_of(uint64_t(record[6]) >> 20, 0, 5));
    increments[type == kTypeX ? kCntRecordsX : kCntRecordsZ] = 1;
    if (bit_of(record, 170)) {
      frame_invalid = true;
      increments[kCntFailed] += 1;
      irq_set |= kIrqFailed | kIrqInvalid;
    }
  }
  if (overrun[kTypeX] || overrun[kTypeZ]) frame_invalid = true;
  frame_current = current_next;

  // counters and interrupt
  bool irq_next = (irq_status & irq_enable) != 0;
  // increments reach the counters one cycle after their event
  for (int index = 0; index < kCounters; ++index) {
    uint64_t sum = counters[index] + counter_steps[index];
    counters[index] = apb_counter_clear ? 0 : uint32_t(std::min<uint64_t>(sum, 0xFFFFFFFFull));
  }
  counter_steps = increments;
  if (apb_clear_errors) {
    irq_status = 0;
    if (!issue.halt) cause = kCauseNone;
  }
  irq_status = uint8_t((irq_status & ~irq_clear) | irq_set);
  irq = irq_next;

  // register writes
  if (write_ctrl) {
    arm = (ctrl_byte & kCtrlArm) != 0;
    readout_en = (ctrl_byte & kCtrlReadoutEn) != 0;
  }
  if (write_entry) entry = ((entry & ~byte_mask) | (in.pwdata & byte_mask)) & 0xFFF;
  if (write_timeout) timeout = (timeout & ~byte_mask) | (in.pwdata & byte_mask);
  if (write_enable) irq_enable = uint8_t((irq_enable & ~byte_mask) | (in.pwdata & byte_mask));

  trig_last = in.trig_in;
  ++cycle;
  return out;
}

Model::Model() : s_(std::make_unique<State>()) {}
Model::~Model() = default;

Outputs Model::step(const Inputs& in) { return s_->step(in); }

int Model::state() const { return s_->state; }
int Model::cause() const { return s_->cause; }
uint32_t Model::pc() const { return s_->halt_pc; }
uint64_t Model::timer() const { return s_->timer; }
uint64_t Model::halt_time() const { return s_->halt_time; }
uint32_t Model::counter(int index) const {
  return index >= 0 && index < kCounters ? s_->counters[index] : 0;
}
bool Model::frame_current() const { return s_->frame_current; }
bool Model::frame_invalid() const { return s_->frame_invalid; }
bool Model::frame_bit(int type, int qubit) const {
  return type >= 0 && type < 2 && qubit >= 0 && qubit < kDataQubits && s_->frame[type][qubit];
}
uint64_t Model::cycle() const { return s_->cycle; }

}  // namespace rfs

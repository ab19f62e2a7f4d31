#include "sar_rfs_progen.h"

#include <algorithm>
#include <climits>

#include "sar_rfs_isa.h"

namespace rfs {

namespace {

using namespace rfs::isa;

constexpr int kQubits = 337;
constexpr int kPorts = 16;
constexpr int kMaxLength = 4000;
constexpr int kLead = 4;
constexpr int kMargin = 2;
constexpr int kMinRoundDelay = 16;
constexpr int kUnknown = INT_MAX / 4;

// After a port-full stall the new EVENT lies at least 8 cycles ahead of the timer, and after a
// pending-full stall a ROUND at least 3 spacings ahead, so the generator bounds the slack there.
constexpr int kEventSlackBound = 8;
constexpr int kRoundSlackBound = 3 * kMinRoundDelay - 8;

class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed ^ 0x6A09E667F3BCC909ull) {}

  uint64_t next() {
    state_ += 0x9E3779B97F4A7C15ull;
    uint64_t z = state_;
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }

  int below(int n) { return n <= 1 ? 0 : int(next() % uint64_t(n)); }
  int range(int low, int high) { return high <= low ? low : low + below(high - low + 1); }
  bool chance(int percent) { return below(100) < percent; }

 private:
  uint64_t state_;
};

// Slack is a lower bound of cursor - timer at the next issue. Resync marks a path on which a
// wait left the slack unknown and the asap flag set, so the next EVENT or ROUND lands at the lead.
struct Timing {
  int slack = -1;
  bool resync = false;
};

Timing merge(const Timing& a, const Timing& b) {
  return {std::min(a.slack, b.slack), a.resync || b.resync};
}

enum Kind { kKindEvent, kKindWait, kKindRound, kKindLoop, kKindBranch, kKindMeasure, kKindSync,
            kKindFrameClear, kKinds };

class Generator {
 public:
  Generator(uint64_t seed, const ProgenOptions& options) : random_(seed), options_(options) {}

  ProgenResult run() {
    int length = std::clamp(options_.length, 1, kMaxLength);
    pick_qubits();
    Timing timing;
    emit(wait(uint32_t(random_.range(8, 40))), &timing, 1, 0);
    block(length, 0, &timing);
    if (timing.resync) place_event(&timing);
    result_.words.push_back(halt());
    return result_;
  }

 private:
  Random random_;
  ProgenOptions options_;
  ProgenResult result_;
  int late_left_ = 0;
  int illegal_left_ = 0;

  int size() const { return int(result_.words.size()); }

  void emit(uint64_t word, Timing* timing, int cost, int delay) {
    result_.words.push_back(word);
    if (timing->slack < kUnknown) timing->slack += delay - cost;
  }

  void pick_qubits() {
    int count = std::max(1, options_.max_qubits);
    for (int i = 0; i < count; ++i) result_.qubits.push_back(random_.below(kQubits));
    std::sort(result_.qubits.begin(), result_.qubits.end());
    result_.qubits.erase(std::unique(result_.qubits.begin(), result_.qubits.end()), result_.qubits.end());
    for (int g = 0; g < 4; ++g) {
      int members = std::max(1, options_.group_size);
      for (int i = 0; i < members; ++i) {
        // the frame part of a group condition reads data qubits, so half the members are data
        result_.group_masks[g].set(i % 2 ? random_.below(169) : random_.below(kQubits));
      }
    }
    late_left_ = options_.late_events;
    illegal_left_ = options_.illegal;
  }

  Kind choose(int depth) {
    int weights[kKinds] = {options_.event_weight,  options_.wait_weight,
                           options_.round_weight,  depth < options_.max_loop_depth ? options_.loop_weight : 0,
                           options_.branch_weight, options_.measure_weight,
                           options_.sync_weight,   options_.frame_clear_weight};
    if (!options_.trigger_sync && !options_.frame_conditions) weights[kKindSync] = 0;
    int total = 0;
    for (int w : weights) total += std::max(0, w);
    if (total == 0) return kKindEvent;
    int pick = random_.below(total);
    for (int k = 0; k < kKinds; ++k) {
      pick -= std::max(0, weights[k]);
      if (pick < 0) return Kind(k);
    }
    return kKindEvent;
  }

  // the smallest delay that keeps the next EVENT or ROUND on time on every path
  int needed(const Timing& timing) const {
    if (timing.slack >= kUnknown) return 0;
    return std::max(0, kLead + kMargin - timing.slack);
  }

  void settle(Timing* timing, int delay, int bound) {
    int slack = timing->slack >= kUnknown ? bound : std::min(timing->slack + delay, bound);
    if (timing->resync) slack = std::min(slack, kLead);
    timing->slack = slack;
    timing->resync = false;
  }

  // a WAIT in front when the delay field alone cannot restore the slack
  int room(Timing* timing, int low, int high) {
    int need = std::max(low, needed(*timing));
    if (need > high) {
      int extra = need - high + random_.range(0, 8) + 1;
      emit(wait(uint32_t(extra)), timing, 1, extra);
      need = std::max(low, needed(*timing));
    }
    return random_.range(need, std::max(need, high));
  }

  void place_event(Timing* timing) {
    int delay = room(timing, 1, std::max(1, options_.max_delay));
    int port = random_.below(kPorts);
    uint32_t mask = uint32_t(random_.next());
    uint8_t code = uint8_t(random_.next());
    emit(event(port, mask, code, uint16_t(delay)), timing, 1, delay);
    settle(timing, delay, kEventSlackBound);
  }

  void place_round(Timing* timing) {
    int delay = room(timing, kMinRoundDelay, std::max(kMinRoundDelay, options_.max_delay * 4));
    int types = random_.range(1, 3);
    bool final_round = options_.final_rounds && random_.chance(25);
    bool from_data = options_.data_rounds && random_.chance(25);
    emit(round(types & 1, types & 2, final_round, from_data, uint16_t(delay)), timing, 1, delay);
    settle(timing, delay, kRoundSlackBound);
    ++result_.rounds;
  }

  void place_late(Timing* timing) {
    if (timing->resync) place_event(timing);
    int delay = room(timing, 1, std::max(1, options_.max_delay));
    int port = random_.below(kPorts);
    emit(event(port, 1, 1, uint16_t(delay)), timing, 1, delay);
    settle(timing, delay, kEventSlackBound);
    emit(event(port, 2, 2, 0), timing, 1, 0);
  }

  uint64_t illegal_word() {
    switch (random_.below(6)) {
      case 0: return uint64_t(random_.chance(50) ? 0 : random_.range(10, 15)) << 60;
      case 1: return round(false, false, false, false, 20);
      case 2: return op(kBranch, 0) | field(uint64_t(random_.range(5, 7)), 57, 3);
      case 3: return branch(kGroup, uint32_t(random_.below(4)), false, true, 0, Frame(3));
      case 4: return branch(kQubit, uint32_t(random_.range(kQubits, 511)), false, true, 0);
      default: return uint64_t(15) << 60 | random_.next() >> 4;
    }
  }

  void block(int budget, int depth, Timing* timing) {
    int end = size() + budget;
    while (size() < end) {
      int left = end - size();
      if (timing->resync) {
        if (random_.chance(20) && left > 2) place_round(timing);
        else place_event(timing);
        continue;
      }
      if (depth == 0 && late_left_ > 0 && random_.chance(2)) {
        --late_left_;
        place_late(timing);
        continue;
      }
      if (depth == 0 && illegal_left_ > 0 && random_.chance(2)) {
        --illegal_left_;
        emit(illegal_word(), timing, 1, 0);
        continue;
      }
      Kind kind = choose(depth);
      if ((kind == kKindLoop || kind == kKindBranch || kind == kKindMeasure) && left < 6) kind = kKindEvent;
      switch (kind) {
        case kKindEvent: place_event(timing); break;
        case kKindWait: {
          int delay = random_.range(1, std::max(1, options_.max_wait));
          emit(wait(uint32_t(delay)), timing, 1, delay);
          break;
        }
        case kKindRound: place_round(timing); break;
        case kKindLoop: place_loop(std::min(left, random_.range(4, 24)), depth, timing); break;
        case kKindBranch: place_branch(std::min(left - 1, random_.range(1, 10)), depth, timing); break;
        case kKindMeasure: place_measure(std::min(left - 1, random_.range(1, 10)), depth, timing); break;
        case kKindSync: place_sync(timing); break;
        default: emit(frame_clear(), timing, 1, 0); break;
      }
    }
  }

  void place_loop(int budget, int depth, Timing* timing) {
    int reg = depth;
    int count = random_.range(1, std::max(1, options_.max_loop_count));
    emit(set(reg, uint16_t(count)), timing, 1, 0);
    int start = size();
    Timing entry = *timing;
    entry.slack = std::min(entry.slack, kEventSlackBound + kLead);
    Timing body = entry;
    block(std::max(1, budget - 3), depth + 1, &body);
    if (body.resync) place_event(&body);
    // the body must give back the slack it started with, after the taken LOOP
    if (entry.slack < kUnknown && body.slack - 1 - 3 < entry.slack) {
      int pad = entry.slack - (body.slack - 1 - 3);
      emit(wait(uint32_t(pad)), &body, 1, pad);
    }
    emit(loop(reg, uint16_t(start)), &body, 3, 0);
    *timing = body;
  }

  uint64_t branch_word(Cond cond, uint32_t operand, bool invert, bool asap, int target, Frame frame) {
    return branch(cond, operand, invert, asap, uint16_t(target), frame, 0);
  }

  // a forward branch over a block, taken or not
  void skip_over(Cond cond, uint32_t operand, bool asap, Frame frame, int budget, int depth, Timing* timing,
                 bool wait) {
    bool invert = random_.chance(50);
    int at = size();
    emit(0, timing, 3, 0);
    if (wait) {
      timing->slack = kUnknown;
      timing->resync = true;
    }
    Timing taken = *timing;
    Timing through = *timing;
    block(std::max(1, budget), depth, &through);
    result_.words[at] = branch_word(cond, operand, invert, asap, size(), frame);
    *timing = merge(through, taken);
  }

  void place_branch(int budget, int depth, Timing* timing) {
    Cond cond = kAlways;
    uint32_t operand = 0;
    switch (random_.below(3)) {
      case 0:
        cond = kRegister;
        operand = uint32_t(random_.below(8));
        break;
      case 1:
        cond = kTrigger;
        result_.reads_trigger = true;
        break;
      default: break;
    }
    skip_over(cond, operand, random_.chance(30), kFrameNone, budget, depth, timing, false);
  }

  void place_measure(int budget, int depth, Timing* timing) {
    if (random_.chance(50)) {
      int qubit = result_.qubits[random_.below(int(result_.qubits.size()))];
      skip_over(kQubit, uint32_t(qubit), true, kFrameNone, budget, depth, timing, true);
      return;
    }
    int group = random_.below(4);
    result_.group_used[group] = true;
    Frame frame = kFrameNone;
    if (options_.frame_conditions && random_.chance(50)) {
      frame = random_.chance(50) ? kFrameX : kFrameZ;
      result_.waits_frame = true;
    }
    skip_over(kGroup, uint32_t(group), true, frame, budget, depth, timing, true);
  }

  void place_sync(Timing* timing) {
    bool frame_source = options_.frame_conditions && (!options_.trigger_sync || random_.chance(50));
    if (frame_source) result_.waits_frame = true;
    else result_.waits_trigger = true;
    emit(sync(frame_source, true), timing, 1, 0);
    timing->slack = kUnknown;
    timing->resync = true;
  }
};

}  // namespace

ProgenResult generate_program(uint64_t seed, const ProgenOptions& options) {
  Generator generator(seed, options);
  ProgenResult result = generator.run();
  for (int g = 0; g < 4; ++g) {
    if (!result.group_used[g]) result.group_masks[g].reset();
  }
  return result;
}

std::vector<uint64_t> random_program(uint64_t seed, const ProgenOptions& options) {
  return generate_program(seed, options).words;
}

}  // namespace rfs

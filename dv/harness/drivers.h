#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>

#include "../model/sar_model.h"
#include "../sampler/sar_sampler.h"
#include "pins.h"

namespace top {

// AXI4-Stream source of round beats
class StreamSource {
 public:
  explicit StreamSource(sar::Rng& rng) : rng_(rng) {}

  void push(const sar::Beat& beat) { queue_.push_back(beat); }
  void push(const std::vector<sar::Beat>& beats) {
    for (const auto& beat : beats) queue_.push_back(beat);
  }
  void clear() {
    queue_.clear();
    valid_ = false;
  }
  bool idle() const { return queue_.empty() && !valid_; }
  size_t queued() const { return queue_.size() + (valid_ ? 1 : 0); }

  // period 0 sends back to back; a period paces beats on a fixed schedule from the next beat on
  void set_period(uint64_t period, uint64_t now) {
    period_ = period;
    schedule_start_ = now;
    scheduled_ = 0;
  }
  void set_gaps(double chance, int longest) {
    gap_chance_ = chance;
    gap_longest_ = std::max(longest, 1);
    gap_left_ = 0;
    gap_drawn_ = false;
  }

  void drive(Pins& pins, uint64_t now) {
    if (!pins.rst_n) {
      // a beat that reset caught is offered again afterwards
      if (valid_) queue_.push_front(current_);
      valid_ = false;
      pins.s_tvalid = false;
      return;
    }
    if (!valid_ && !queue_.empty()) {
      if (gap_left_ > 0) {
        --gap_left_;
      } else if (gap_chance_ > 0 && !gap_drawn_ && rng_.chance(gap_chance_)) {
        gap_left_ = 1 + static_cast<int>(rng_.below(gap_longest_));
        gap_drawn_ = true;
        --gap_left_;
      } else if (period_ == 0 || now >= due()) {
        current_ = queue_.front();
        queue_.pop_front();
        valid_ = true;
        gap_drawn_ = false;
        offered_at_ = now;
      }
    }
    pins.s_tvalid = valid_;
    if (valid_) pins.s_tdata = current_.pack();
  }

  // called after the edge; returns true when the beat was taken
  bool taken(const Pins& pins, uint64_t now, sar::Beat* beat) {
    if (!(pins.rst_n && valid_ && pins.s_tready)) return false;
    *beat = current_;
    valid_ = false;
    ++sent;
    uint64_t wait = now - offered_at_;
    if (period_) {
      uint64_t late = now - due();
      if (late > max_late) max_late = late;
      if (late >= period_) ++lost;
      ++scheduled_;
    }
    if (wait > max_wait) max_wait = wait;
    return true;
  }

  uint64_t sent = 0;
  uint64_t max_wait = 0;   // cycles a beat stood with tvalid high
  uint64_t max_late = 0;   // cycles behind the schedule when taken
  uint64_t lost = 0;       // beats taken a whole period or more behind the schedule

 private:
  uint64_t due() const { return schedule_start_ + scheduled_ * period_; }

  sar::Rng& rng_;
  std::deque<sar::Beat> queue_;
  sar::Beat current_;
  bool valid_ = false;
  uint64_t offered_at_ = 0;
  uint64_t period_ = 0;
  uint64_t schedule_start_ = 0;
  uint64_t scheduled_ = 0;
  double gap_chance_ = 0;
  int gap_longest_ = 1;
  int gap_left_ = 0;
  bool gap_drawn_ = false;
};

// AXI4-Stream sink of records with random backpressure
class StreamSink {
 public:
  explicit StreamSink(sar::Rng& rng) : rng_(rng) {}

  void set_ready_chance(double chance) { ready_chance_ = chance; }
  void set_stalls(double chance, int longest) {
    stall_chance_ = chance;
    stall_longest_ = longest;
  }
  void stall_for(uint64_t cycles) { stall_left_ = cycles; }
  void hold(bool on) { held_ = on; }
  bool stalled() const { return held_ || stall_left_ > 0; }

  void drive(Pins& pins) {
    if (stall_left_ == 0 && stall_chance_ > 0 && rng_.chance(stall_chance_)) {
      stall_left_ = 1 + rng_.below(stall_longest_);
    }
    bool ready;
    if (held_) {
      ready = false;
    } else if (stall_left_ > 0) {
      --stall_left_;
      ready = false;
    } else {
      ready = ready_chance_ >= 1.0 || rng_.chance(ready_chance_);
    }
    pins.m_tready = ready;
  }

 private:
  sar::Rng& rng_;
  double ready_chance_ = 1.0;
  double stall_chance_ = 0;
  int stall_longest_ = 1;
  uint64_t stall_left_ = 0;
  bool held_ = false;
};

// APB4 master, one access at a time
class ApbMaster {
 public:
  struct Access {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    uint32_t strb = 0xF;
    std::function<void(uint32_t rdata, bool error, uint64_t cycle)> done;
  };

  void push(const Access& access) { queue_.push_back(access); }
  bool idle() const { return queue_.empty() && state_ == kIdle; }

  void drive(Pins& pins) {
    if (state_ == kIdle && !queue_.empty() && pins.rst_n) {
      current_ = queue_.front();
      queue_.pop_front();
      state_ = kSetup;
    } else if (state_ == kSetup) {
      state_ = kAccess;
    }
    pins.psel = state_ != kIdle;
    pins.penable = state_ == kAccess;
    pins.pwrite = current_.write;
    pins.paddr = current_.addr & 0xFFF;
    pins.pwdata = current_.write ? current_.data : 0;
    pins.pstrb = current_.write ? current_.strb : 0;
    pins.pprot = 0;
    if (state_ == kIdle) {
      pins.pwrite = false;
      pins.paddr = 0;
    }
  }

  // after the edge: the access completes when the access phase met pready
  bool completed(const Pins& pins, uint64_t now, Access* access, uint32_t* rdata, bool* error) {
    if (state_ != kAccess || !pins.pready) return false;
    *access = current_;
    *rdata = pins.prdata;
    *error = pins.pslverr;
    state_ = kIdle;
    if (current_.done) current_.done(*rdata, *error, now);
    return true;
  }

  void abandon() {
    queue_.clear();
    state_ = kIdle;
  }

 private:
  enum State { kIdle, kSetup, kAccess };
  std::deque<Access> queue_;
  Access current_;
  State state_ = kIdle;
};

}  // namespace top

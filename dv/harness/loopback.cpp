#include <deque>
#include <memory>

#include "../model/sar_model.h"
#include "pins.h"
#include "scoreboard.h"
#include "svdpi.h"

extern "C" {
void sar_mon_open();
void sar_mon_peel_start();
void sar_mon_edge(int addr, int round, int kind);
void sar_mon_commit(svBit failed, int cause, svBit top_open, int last_round);
void sar_mon_carry(const svBitVecVal* mask);
}

namespace top {

// stands in for the design in the dry build and decodes in-order runs with the model
class LoopbackDut : public Dut {
 public:
  LoopbackDut() = default;
  explicit LoopbackDut(const std::string& fault) : fault_(fault) {}

  void settle(Pins& pins) override {
    in_ = pins;
    pins.s_tready = pins.rst_n && waiting_.size() < 3;
    pins.m_tvalid = pins.rst_n && !output_.empty();
    if (pins.m_tvalid) {
      pins.m_tdata = output_.front().rec.pack();
      pins.m_tlast = output_.front().rec.last;
    }
    pins.pready = pins.rst_n;
    pins.pslverr = false;
    pins.prdata = 0;
    if (pins.psel && pins.penable) {
      uint32_t a = pins.paddr & 0xFFC;
      bool writable = a == kRegCtrl || a == kRegBudget || a == kRegWeights;
      pins.pslverr = a >= kRegEnd || (pins.pwrite && !writable);
      if (!pins.pwrite) pins.prdata = read(a);
    }
    out_ = pins;
  }

  void clock() override {
    ++cycle_;
    if (!in_.rst_n) {
      *this = LoopbackDut(fault_);
      return;
    }
    if (in_.s_tvalid && out_.s_tready) take(sar::Beat::unpack(in_.s_tdata.data()));
    if (out_.m_tvalid && in_.m_tready) output_.pop_front();
    if (in_.psel && in_.penable && in_.pwrite && !out_.pslverr) {
      uint32_t a = in_.paddr & 0xFFC;
      if (a == kRegBudget) {
        budget_ = std::max<uint32_t>(byte_merge(budget_, in_.pwdata, in_.pstrb) & 0xFFFF, 32);
      } else if (a == kRegWeights) {
        shadow_ = byte_merge(shadow_, in_.pwdata, in_.pstrb);
        pending_ = true;
      }
    }
    if (!waiting_.empty() && waiting_.front().due <= cycle_ && output_.size() < 2) {
      Window w = waiting_.front();
      waiting_.pop_front();
      sar_mon_open();
      if (pending_) {
        active_ = shadow_;
        generation_ = (generation_ + 1) % 16;
        pending_ = false;
      }
      w.in.weights = unpack_weights(fault_ == "stale" ? kWeightsReset : active_);
      if (carry_valid_) w.in.carry_in = carry_;
      finish_window(w);
    }
  }

  const char* name() const override { return "loopback"; }

 private:
  struct Window {
    sar::WindowIn in;
    uint32_t first = 0;
    int rounds = 0;
    bool first_of_run = false;
    uint64_t due = 0;
  };
  struct Out {
    sar::Record rec;
  };

  uint32_t read(uint32_t a) const {
    switch (a) {
      case kRegId: return kIdValue;
      case kRegBudget: return budget_;
      case kRegWeights: return shadow_;
      case kRegActiveWeights: return active_;
      default: return 0;
    }
  }

  void take(const sar::Beat& beat) {
    if (beat.index == 0) {
      meas_.clear();
      first_of_run_ = true;
    } else if (beat.index != meas_.size()) {
      return;
    }
    meas_.push_back(beat.meas);
    int r = static_cast<int>(beat.index);
    int window = -1;
    int rounds = 0;
    if (beat.final_flag) {
      window = r < 26 ? 0 : (r - 13) / 13;
      rounds = r - 13 * window + 1;
    } else if (r >= 25 && (r - 25) % 13 == 0) {
      window = (r - 25) / 13;
      rounds = 26;
    }
    if (window < 0) return;
    Window w;
    w.first = 13 * window;
    w.rounds = rounds;
    w.in.final_window = beat.final_flag;
    w.first_of_run = first_of_run_;
    first_of_run_ = false;
    for (int t = 0; t < rounds; ++t) {
      int q = w.first + t;
      w.in.events.push_back(q ? meas_[q] ^ meas_[q - 1] : meas_[q]);
    }
    w.due = cycle_ + 200;
    waiting_.push_back(w);
  }

  void finish_window(Window& w) {
    if (w.first_of_run) carry_valid_ = false;
    if (carry_valid_) w.in.carry_in = carry_;
    sar::WindowOut out = sar::decode_window(w.in);
    sar::Record rec;
    rec.final_window = w.in.final_window;
    rec.last = w.in.final_window;
    rec.generation = generation_;
    rec.first_round = w.first;
    rec.rounds = w.in.final_window ? w.rounds : 13;
    rec.failed = out.failed();
    rec.cause = out.defect_overflow ? sar::kDefect
                : out.store_overflow ? sar::kEdge
                : out.peel_overflow  ? sar::kPeel
                                     : sar::kNone;
    bool top_open = !w.in.final_window;
    bool faulty = ++windows_ == 3 && !rec.failed;
    if (faulty && fault_ == "edge" && !out.correction.empty()) out.correction.pop_back();
    if (faulty && fault_ == "carry") out.carry_out.flip(5);
    if (faulty && fault_ == "generation") rec.generation ^= 1;
    if (faulty && fault_ == "drop") return;
    if (faulty && fault_ == "edge_store") {
      rec.failed = true;
      rec.cause = sar::kEdge;
    }
    if (!rec.failed) {
      rec.flips = out.flips;
      rec.observable = out.observable;
      if (faulty && fault_ == "flip") rec.flips.flip(7);
      sar_mon_peel_start();
      for (int addr : out.correction) sar_mon_edge(addr, addr / sar::kEdgesPerRound, kind(addr));
    }
    sar_mon_commit(rec.failed, rec.cause, top_open, w.rounds - 1);
    if (!rec.failed && !w.in.final_window) {
      svBitVecVal mask[3] = {0, 0, 0};
      for (int c = 0; c < sar::kChecks; ++c) {
        if (out.carry_out[c]) mask[c / 32] |= 1u << (c % 32);
      }
      sar_mon_carry(mask);
      carry_ = out.carry_out;
      carry_valid_ = true;
    } else {
      carry_valid_ = false;
    }
    output_.push_back({rec});
  }

  static int kind(int addr) {
    int k = addr % sar::kEdgesPerRound;
    return k < 169 ? 0 : k < 253 ? 1 : 2;
  }

  Pins in_;
  Pins out_;
  uint64_t cycle_ = 0;
  std::vector<sar::Checks> meas_;
  bool first_of_run_ = false;
  std::deque<Window> waiting_;
  std::deque<Out> output_;
  sar::Checks carry_;
  bool carry_valid_ = false;
  uint32_t budget_ = kBudgetReset;
  uint32_t shadow_ = kWeightsReset;
  uint32_t active_ = kWeightsReset;
  bool pending_ = false;
  int generation_ = 0;
  std::string fault_;
  int windows_ = 0;
};

// +loopback_fault=NAME spoils the third window, so the scoreboard's own checks can be seen to fire
std::unique_ptr<Dut> make_dut(const std::vector<std::string>& plusargs, uint64_t) {
  std::string fault;
  for (const auto& arg : plusargs) {
    if (arg.rfind("+loopback_fault=", 0) == 0) fault = arg.substr(16);
  }
  return std::make_unique<LoopbackDut>(fault);
}

}  // namespace top

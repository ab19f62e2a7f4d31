#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "../model/sar_model.h"

namespace top {

// one window as sar_corr_mon saw it, from peel_start (if any) to commit_req
struct CommitGroup {
  bool peeled = false;
  bool failed = false;
  bool top_open = true;
  int last_round = 25;
  uint64_t cycle = 0;
  std::vector<int> edges;  // in emission order, repeats kept
};

class CorrMonitor {
 public:
  void reset();
  void open();
  void phase(int value);
  void peel_start();
  void edge(int addr, int round, int kind);
  void abort(int phase);
  void commit(bool failed, int cause, bool top_open, int last_round);
  void carry(const sar::Checks& mask);

  std::deque<CommitGroup> commits;
  std::deque<sar::Checks> carries;
  std::deque<uint64_t> opens;        // cycles of ctrl.open
  std::vector<std::string> errors;
  int current_phase = 0;
  uint64_t phase_since = 0;
  uint64_t edges_seen = 0;
  uint64_t open_count = 0;
  uint64_t last_open = 0;
  std::vector<std::pair<int, int>> aborts;  // cause and phase of each aborted window

 private:
  int abort_phase_ = -1;
  bool peeling_ = false;
  CommitGroup group_;
};

extern CorrMonitor* g_monitor;
extern uint64_t g_cycle;

}  // namespace top

#include "monitor.h"

#include <cstdio>

#include "svdpi.h"

namespace top {

CorrMonitor* g_monitor = nullptr;
uint64_t g_cycle = 0;

void CorrMonitor::reset() {
  commits.clear();
  carries.clear();
  opens.clear();
  errors.clear();
  current_phase = 0;
  abort_phase_ = -1;
  phase_since = g_cycle;
  peeling_ = false;
  group_ = CommitGroup();
}

void CorrMonitor::open() {
  opens.push_back(g_cycle);
  ++open_count;
  last_open = g_cycle;
}

void CorrMonitor::phase(int value) {
  current_phase = value;
  phase_since = g_cycle;
}

void CorrMonitor::peel_start() {
  if (peeling_) {
    errors.push_back("cycle " + std::to_string(g_cycle) + ": peel_start twice in one window");
  }
  peeling_ = true;
  group_ = CommitGroup();
  group_.peeled = true;
}

void CorrMonitor::edge(int addr, int round, int kind) {
  ++edges_seen;
  if (!peeling_) {
    errors.push_back("cycle " + std::to_string(g_cycle) + ": correction edge " +
                     std::to_string(addr) + " outside peel_start to commit_req");
    return;
  }
  if (addr < 0 || addr >= sar::kWindowRounds * sar::kEdgesPerRound || kind > 2 ||
      addr / sar::kEdgesPerRound != round) {
    errors.push_back("cycle " + std::to_string(g_cycle) + ": malformed edge reference, address " +
                     std::to_string(addr) + " round " + std::to_string(round) + " kind " +
                     std::to_string(kind));
    return;
  }
  group_.edges.push_back(addr);
}

void CorrMonitor::abort(int phase) { abort_phase_ = phase; }

void CorrMonitor::commit(bool failed, int cause, bool top_open, int last_round) {
  if (failed && abort_phase_ >= 0) aborts.emplace_back(cause, abort_phase_);
  abort_phase_ = -1;
  if (!peeling_) group_ = CommitGroup();
  group_.failed = failed;
  group_.top_open = top_open;
  group_.last_round = last_round;
  group_.cycle = g_cycle;
  commits.push_back(group_);
  group_ = CommitGroup();
  peeling_ = false;
}

void CorrMonitor::carry(const sar::Checks& mask) { carries.push_back(mask); }

}  // namespace top

using top::g_monitor;

extern "C" {

void sar_mon_open() {
  if (g_monitor) g_monitor->open();
}

void sar_mon_phase(int phase) {
  if (g_monitor) g_monitor->phase(phase);
}

void sar_mon_peel_start() {
  if (g_monitor) g_monitor->peel_start();
}

void sar_mon_edge(int addr, int round, int kind) {
  if (g_monitor) g_monitor->edge(addr, round, kind);
}

void sar_mon_abort(int phase) {
  if (g_monitor) g_monitor->abort(phase);
}

void sar_mon_commit(svBit failed, int cause, svBit top_open, int last_round) {
  if (g_monitor) g_monitor->commit(failed, cause, top_open, last_round);
}

void sar_mon_carry(const svBitVecVal* mask) {
  if (!g_monitor) return;
  sar::Checks checks;
  for (int c = 0; c < sar::kChecks; ++c) {
    if ((mask[c / 32] >> (c % 32)) & 1u) checks.set(c);
  }
  g_monitor->carry(checks);
}

}

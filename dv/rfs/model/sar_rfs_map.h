#pragma once

#include <cstdint>

#include "../../../sw/sar_rfs_regs.h"

// register map of the sequencer, taken from the shipped register header
namespace rfs::regs {

enum Reg : uint16_t {
  kRegId = SAR_RFS_ID_OFFSET,
  kRegCtrl = SAR_RFS_CTRL_OFFSET,
  kRegStatus = SAR_RFS_STATUS_OFFSET,
  kRegEntry = SAR_RFS_ENTRY_OFFSET,
  kRegTimeout = SAR_RFS_TIMEOUT_OFFSET,
  kRegIrqEnable = SAR_RFS_IRQ_ENABLE_OFFSET,
  kRegIrqStatus = SAR_RFS_IRQ_STATUS_OFFSET,
  kRegHaltTimeLo = SAR_RFS_HALT_TIME_LO_OFFSET,
  kRegHaltTimeHi = SAR_RFS_HALT_TIME_HI_OFFSET,
  kRegSentX = SAR_RFS_SENT_X_OFFSET,
  kRegCoveredX = SAR_RFS_COVERED_X_OFFSET,
  kRegSentZ = SAR_RFS_SENT_Z_OFFSET,
  kRegCoveredZ = SAR_RFS_COVERED_Z_OFFSET,
  kRegCounters = SAR_RFS_CNT_OFFSET(0),
  kRegFrameX = SAR_RFS_FRAME_X_OFFSET(0),
  kRegFrameZ = SAR_RFS_FRAME_Z_OFFSET(0),
  kRegGroup = SAR_RFS_GROUP_OFFSET(0, 0),
  kRegTable = SAR_RFS_TABLE_WEIGHTS_OFFSET(0),
  kRegProgram = SAR_RFS_PROGRAM_LO_OFFSET(0),
};

constexpr uint32_t kIdValue = SAR_RFS_ID_RESET;

// counters in register order
enum Counter : int {
  kCntEvents = SAR_RFS_CNT_EVENTS,
  kCntLate = SAR_RFS_CNT_LATE,
  kCntIq = SAR_RFS_CNT_IQ,
  kCntIqDrop = SAR_RFS_CNT_IQ_DROP,
  kCntDuplicate = SAR_RFS_CNT_DUPLICATE,
  kCntMissing = SAR_RFS_CNT_MISSING,
  kCntRoundsX = SAR_RFS_CNT_ROUNDS_X,
  kCntRoundsZ = SAR_RFS_CNT_ROUNDS_Z,
  kCntOverrun = SAR_RFS_CNT_OVERRUN,
  kCntRecordsX = SAR_RFS_CNT_RECORDS_X,
  kCntRecordsZ = SAR_RFS_CNT_RECORDS_Z,
  kCntFailed = SAR_RFS_CNT_FAILED,
  kCounters = SAR_RFS_COUNTERS,
};

constexpr const char* kCounterNames[kCounters] = {
    "CNT_EVENTS",   "CNT_LATE",     "CNT_IQ",      "CNT_IQ_DROP",   "CNT_DUPLICATE",
    "CNT_MISSING",  "CNT_ROUNDS_X", "CNT_ROUNDS_Z", "CNT_OVERRUN",  "CNT_RECORDS_X",
    "CNT_RECORDS_Z", "CNT_FAILED"};

static_assert(SAR_RFS_CNT_OFFSET(kCntFailed) == SAR_RFS_CNT_FAILED_OFFSET,
              "counter offsets out of order");

enum Ctrl : uint32_t {
  kCtrlStart = SAR_RFS_CTRL_START_MASK,
  kCtrlStop = SAR_RFS_CTRL_STOP_MASK,
  kCtrlArm = SAR_RFS_CTRL_ARM_MASK,
  kCtrlReadoutEn = SAR_RFS_CTRL_READOUT_EN_MASK,
  kCtrlClearErrors = SAR_RFS_CTRL_CLEAR_ERRORS_MASK,
  kCtrlFrameClear = SAR_RFS_CTRL_FRAME_CLEAR_MASK,
  kCtrlCounterClear = SAR_RFS_CTRL_COUNTER_CLEAR_MASK,
};

enum State : int {
  kStateStopped = SAR_RFS_STATE_STOPPED,
  kStateRunning = SAR_RFS_STATE_RUNNING,
  kStateDraining = SAR_RFS_STATE_DRAINING,
};

// halt causes of STATUS.CAUSE
enum Cause : int {
  kCauseNone = SAR_RFS_CAUSE_NONE,
  kCauseHalt = SAR_RFS_CAUSE_HALT,
  kCauseLate = SAR_RFS_CAUSE_LATE,
  kCauseTimeout = SAR_RFS_CAUSE_TIMEOUT,
  kCauseFrame = SAR_RFS_CAUSE_FRAME,
  kCauseIllegal = SAR_RFS_CAUSE_ILLEGAL,
  kCauseAddress = SAR_RFS_CAUSE_ADDRESS,
  kCauseStop = SAR_RFS_CAUSE_STOP,
};

enum Irq : uint32_t {
  kIrqDone = SAR_RFS_IRQ_DONE,
  kIrqError = SAR_RFS_IRQ_ERROR,
  kIrqOverrun = SAR_RFS_IRQ_OVERRUN,
  kIrqInvalid = SAR_RFS_IRQ_INVALID,
  kIrqDrop = SAR_RFS_IRQ_DROP,
  kIrqMissing = SAR_RFS_IRQ_MISSING,
  kIrqDuplicate = SAR_RFS_IRQ_DUPLICATE,
  kIrqFailed = SAR_RFS_IRQ_FAILED,
};

}  // namespace rfs::regs

#pragma once

#include <cstdint>

// instruction encoding of the sequencer, as the interface description gives it
namespace rfs::isa {

enum Opcode : uint64_t {
  kEvent = 1,
  kWait = 2,
  kRound = 3,
  kBranch = 4,
  kSet = 5,
  kLoop = 6,
  kSync = 7,
  kFrameClear = 8,
  kHalt = 9,
};

enum Cond : uint64_t { kQubit = 0, kGroup = 1, kRegister = 2, kTrigger = 3, kAlways = 4 };
enum Frame : uint64_t { kFrameNone = 0, kFrameX = 1, kFrameZ = 2 };

constexpr uint64_t field(uint64_t value, int lsb, int width) {
  return (value & ((width == 64) ? ~0ull : ((1ull << width) - 1))) << lsb;
}

constexpr uint64_t op(Opcode code, uint16_t delay) {
  return field(code, 60, 4) | field(delay, 0, 16);
}

constexpr uint64_t event(int port, uint32_t mask, uint8_t code, uint16_t delay) {
  return op(kEvent, delay) | field(port, 56, 4) | field(code, 48, 8) | field(mask, 16, 32);
}

constexpr uint64_t wait(uint32_t delay) { return field(kWait, 60, 4) | field(delay, 0, 32); }

constexpr uint64_t round(bool x, bool z, bool final_round, bool from_data, uint16_t delay) {
  return op(kRound, delay) | field(x, 59, 1) | field(z, 58, 1) | field(final_round, 57, 1) |
         field(from_data, 56, 1);
}

constexpr uint64_t branch(Cond cond, uint32_t operand, bool invert, bool asap, uint16_t target,
                          Frame frame = kFrameNone, uint16_t delay = 0) {
  return op(kBranch, delay) | field(cond, 57, 3) | field(invert, 56, 1) | field(asap, 55, 1) |
         field(frame, 53, 2) | field(operand, 32, 9) | field(target, 16, 12);
}

constexpr uint64_t set(int reg, uint16_t value, uint16_t delay = 0) {
  return op(kSet, delay) | field(reg, 56, 3) | field(value, 16, 16);
}

constexpr uint64_t loop(int reg, uint16_t target, uint16_t delay = 0) {
  return op(kLoop, delay) | field(reg, 56, 3) | field(target, 16, 12);
}

constexpr uint64_t sync(bool frame_source, bool asap, uint16_t delay = 0) {
  return op(kSync, delay) | field(frame_source, 59, 1) | field(asap, 55, 1);
}

constexpr uint64_t frame_clear(uint16_t delay = 0) { return op(kFrameClear, delay); }

constexpr uint64_t halt(uint16_t delay = 0) { return op(kHalt, delay); }

}  // namespace rfs::isa

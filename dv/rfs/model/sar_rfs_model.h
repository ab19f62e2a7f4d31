#pragma once

#include <cstdint>
#include <memory>

namespace rfs {

// type index of the round masters and record slaves
enum Type : int { kTypeX = 0, kTypeZ = 1 };

// pins of one cycle, sampled at the rising edge that ends the cycle
struct Inputs {
  bool rst_n = false;
  bool iq_valid = false;
  uint64_t iq_data = 0;
  bool syn_ready[2] = {false, false};
  bool rec_valid[2] = {false, false};
  uint32_t rec_data[2][8] = {};  // word k holds record bits 32k + 31 to 32k
  bool rec_last[2] = {false, false};
  bool trig_in = false;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
};

// outputs of the same cycle; fields that the specification leaves free are masked
struct Outputs {
  bool iq_ready = false;
  bool rec_ready[2] = {false, false};
  bool syn_valid[2] = {false, false};
  uint32_t syn_data[2][4] = {};  // word k holds beat bits 32k + 31 to 32k
  uint16_t ev_valid = 0;
  uint32_t ev_mask[16] = {};
  uint8_t ev_code[16] = {};
  bool irq = false;
  bool pready = false;
  bool pslverr = false;
  uint32_t prdata = 0;
  uint32_t prdata_mask = 0;  // bits of prdata that are defined in this cycle
};

class Model {
 public:
  Model();
  ~Model();
  Model(const Model&) = delete;
  Model& operator=(const Model&) = delete;

  // outputs of this cycle from the state and this cycle's inputs, then the clock edge
  Outputs step(const Inputs& in);

  // state for tests and reports, as seen in the cycle about to be stepped
  int state() const;             // 0 stopped, 1 running, 2 draining
  int cause() const;             // halt cause of the last halt
  uint32_t pc() const;           // program counter of the last halt
  uint64_t timer() const;        // timer value
  uint64_t halt_time() const;    // timer at the last halt
  uint32_t counter(int index) const;  // counter in register order, CNT_EVENTS = 0
  bool frame_current() const;
  bool frame_invalid() const;
  bool frame_bit(int type, int qubit) const;  // type 0 the X frame, 1 the Z frame, patch numbering
  uint64_t cycle() const;        // cycles stepped since construction

 private:
  struct State;
  std::unique_ptr<State> s_;
};

}  // namespace rfs

#pragma once

#include <bitset>
#include <cstdint>
#include <vector>

namespace rfs {

// densities are weights of the instruction mix, 0 leaves a kind out
struct ProgenOptions {
  int length = 200;          // instructions before the closing HALT, loop bodies included
  int event_weight = 40;
  int wait_weight = 6;
  int round_weight = 6;
  int loop_weight = 4;       // SET and LOOP nests
  int branch_weight = 8;     // REGISTER, TRIGGER and ALWAYS conditions
  int measure_weight = 4;    // QUBIT and GROUP conditions
  int sync_weight = 2;
  int frame_clear_weight = 1;
  int max_delay = 24;        // delay of EVENT and ROUND
  int max_wait = 400;        // delay of WAIT
  int max_loop_count = 4;
  int max_loop_depth = 2;
  int max_qubits = 6;        // distinct qubits the QUBIT conditions read
  int group_size = 4;        // qubits in each group the program reads
  bool frame_conditions = false;   // GROUP with a frame and SYNC on the frame
  bool trigger_sync = true;
  bool final_rounds = true;
  bool data_rounds = true;
  int late_events = 0;       // EVENTs placed in the past, each halts the run if reached
  int illegal = 0;           // illegal instructions placed in straight-line code
};

struct ProgenResult {
  std::vector<uint64_t> words;                // program from address 0, ENTRY 0
  std::vector<int> qubits;                    // qubits of QUBIT conditions
  std::bitset<337> group_masks[4];            // masks to write to the four groups
  bool group_used[4] = {false, false, false, false};
  bool waits_trigger = false;                 // SYNC on trig_in
  bool reads_trigger = false;                 // TRIGGER conditions
  bool waits_frame = false;                   // GROUP with a frame or SYNC on the frame
  int rounds = 0;                             // ROUND instructions placed
};

ProgenResult generate_program(uint64_t seed, const ProgenOptions& options);

std::vector<uint64_t> random_program(uint64_t seed, const ProgenOptions& options);

}  // namespace rfs

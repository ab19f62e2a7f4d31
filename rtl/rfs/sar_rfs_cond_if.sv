interface sar_rfs_cond_if;
  import sar_rfs_pkg::*;

  // measurement condition of the instruction waiting at issue
  logic       valid;
  logic       group;
  qubit_t     operand;
  frame_sel_e frame;

  // every qubit it reads is fresh in this cycle, and the value it reads
  logic       ready;
  logic       value;

  // the wait ends in this cycle, clear the fresh flags read
  logic       consume;

  // a start clears every fresh flag
  logic       start;

  modport core(
      output valid,
      output group,
      output operand,
      output frame,
      input ready,
      input value,
      output consume,
      output start
  );
  modport result(
      input valid,
      input group,
      input operand,
      input frame,
      output ready,
      output value,
      input consume,
      input start
  );
endinterface

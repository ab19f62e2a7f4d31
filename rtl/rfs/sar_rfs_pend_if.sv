interface sar_rfs_pend_if;
  import sar_rfs_pkg::*;

  // ROUND from the core
  logic   push;
  types_t types;
  logic   final_round;
  logic   from_data;
  time_t  deadline;

  // run control from the core
  logic   start;
  logic   flush;
  time_t  timer;

  // pending lists in this cycle
  types_t room;
  logic   idle;

  modport core(
      output push,
      output types,
      output final_round,
      output from_data,
      output deadline,
      output start,
      output flush,
      output timer,
      input room,
      input idle
  );
  modport round(
      input push,
      input types,
      input final_round,
      input from_data,
      input deadline,
      input start,
      input flush,
      input timer,
      output room,
      output idle
  );
endinterface

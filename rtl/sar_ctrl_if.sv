// window control from sar_seq to the engine units, and their status back
interface sar_ctrl_if;
  import sar_pkg::*;

  // from sar_seq
  phase_e phase;
  logic open;
  logic grow_start;
  logic peel_start;
  logic abort;
  logic clear;
  logic commit_req;
  logic rec_failed;
  cause_e rec_cause;
  logic rec_final;
  logic rec_last;
  logic rec_timed;
  logic [4:0] rec_rounds;
  round_index_t rec_first_round;
  logic [3:0] rec_generation;

  // from sar_ingest: shape of the open window, known by the time its last round is extracted
  logic top_open;
  round_t last_round;
  logic extract_done;
  logic fail_defect;

  // from the engine units
  logic seed_idle;
  logic grow_done;
  logic grow_idle;
  logic fail_edge;
  logic uf_idle;
  logic graph_idle;
  logic peel_done;
  logic peel_idle;
  logic fail_peel;
  logic commit_done;
  logic [1:0] queue_count;

  modport seq(
      output phase, open, grow_start, peel_start, abort, clear, commit_req,
      output rec_failed, rec_cause, rec_final, rec_last, rec_timed, rec_rounds, rec_first_round,
      output rec_generation,
      input top_open, last_round, extract_done, fail_defect, seed_idle, grow_done, grow_idle,
      input fail_edge, uf_idle, graph_idle, peel_done, peel_idle, fail_peel, commit_done,
      input queue_count
  );

  modport ingest(
      input phase, open, abort, clear,
      output top_open, last_round, extract_done, fail_defect
  );

  modport graph(
      input phase, open, abort, clear, top_open, last_round,
      output graph_idle
  );

  modport grow(
      input phase, open, grow_start, abort, clear, top_open, last_round,
      output seed_idle, grow_done, grow_idle, fail_edge
  );

  modport uf(input phase, abort, clear, output uf_idle);

  modport peel(
      input phase, peel_start, abort, clear, top_open, last_round,
      output peel_done, peel_idle, fail_peel
  );

  modport commit(
      input phase, open, abort, clear, top_open, last_round, commit_req, rec_failed, rec_cause,
      input rec_final, rec_last, rec_timed, rec_rounds, rec_first_round, rec_generation,
      output commit_done, queue_count
  );

  modport monitor(
      input phase, open, grow_start, peel_start, abort, clear, commit_req, rec_failed,
      input rec_cause, rec_final, rec_last, rec_timed, rec_rounds, rec_first_round, rec_generation,
      input top_open, last_round, extract_done, fail_defect, seed_idle, grow_done, grow_idle,
      input fail_edge, uf_idle, graph_idle, peel_done, peel_idle, fail_peel, commit_done,
      input queue_count
  );
endinterface

// window bookkeeping between sar_ingest and sar_seq
interface sar_win_if;
  import sar_pkg::*;

  // from sar_ingest
  logic open_req;
  logic open_closing;
  round_index_t first_round;
  logic last_round_seen;
  logic win_ready;
  logic win_final;
  logic [4:0] win_rounds;
  logic seq_close;

  // from sar_seq
  logic win_end;

  modport ingest(
      output open_req, open_closing, first_round, last_round_seen, win_ready, win_final,
      output win_rounds, seq_close,
      input win_end
  );

  modport seq(
      input open_req, open_closing, first_round, last_round_seen, win_ready, win_final,
      input win_rounds, seq_close,
      output win_end
  );

  modport monitor(
      input open_req, open_closing, first_round, last_round_seen, win_ready, win_final,
      input win_rounds, seq_close, win_end
  );
endinterface

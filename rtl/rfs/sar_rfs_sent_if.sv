interface sar_rfs_sent_if;
  import sar_rfs_pkg::*;

  // per type, in the cycle a round closes: it counts as sent, or it was dropped
  types_t counted;
  types_t overrun;

  modport round(output counted, output overrun);
  modport frame(input counted, input overrun);
endinterface

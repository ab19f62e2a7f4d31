interface sar_bpd_slot_if;
  import sar_bpd_pkg::*;

  // one slot issued per cycle by the sequencer
  slot_t slot;

  modport seq(output slot);
  modport unit(input slot);
endinterface

// carry mask of a window that ended normally and is not final
interface sar_carry_if;
  import sar_pkg::*;

  logic valid;
  check_mask_t mask;

  modport src(output valid, mask);
  modport sink(input valid, mask);
  modport monitor(input valid, mask);
endinterface

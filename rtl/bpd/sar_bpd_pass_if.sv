interface sar_bpd_pass_if;
  // result of a pass, LatPassResult cycles after the issue of its last slot
  logic done;
  logic converged;
  logic parity;

  modport check(output done, output converged, output parity);
  modport seq(input done, input converged, input parity);
endinterface

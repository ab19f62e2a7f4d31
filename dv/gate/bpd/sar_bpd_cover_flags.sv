// The harness defines this function for the cover module, which the netlist build leaves out.
// Declaring it here keeps the simulator's DPI header, which the harness includes.
import "DPI-C" function int sar_bpd_cover_flags();

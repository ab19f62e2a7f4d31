interface sar_rfs_frm_if;
  import sar_rfs_pkg::*;

  // frame state in patch numbering
  data_bits_t                     x_frame;
  data_bits_t                     z_frame;
  logic                           current;
  logic                           invalid;
  logic [RoundCountWidth-1:0]     sent_x;
  logic [RoundCountWidth-1:0]     covered_x;
  logic [RoundCountWidth-1:0]     sent_z;
  logic [RoundCountWidth-1:0]     covered_z;

  // clears from FRAME CLEAR and from the register
  logic                           clear_core;
  logic                           clear_apb;

  modport frame(
      output x_frame,
      output z_frame,
      output current,
      output invalid,
      output sent_x,
      output covered_x,
      output sent_z,
      output covered_z,
      input clear_core,
      input clear_apb
  );
  modport core(input current, input invalid, output clear_core);
  modport result(input x_frame, input z_frame);
  modport csr(
      input x_frame,
      input z_frame,
      input current,
      input invalid,
      input sent_x,
      input covered_x,
      input sent_z,
      input covered_z,
      output clear_apb
  );
endinterface

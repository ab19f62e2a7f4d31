module sar_commit_chk
  import sar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic commit_req,
    input logic commit_done,
    input logic carry_valid,
    input logic push,
    input logic pop,
    input logic [1:0] queue_count,
    input logic built_failed,
    input qubit_mask_t built_flips,
    input logic built_observable,

    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [RecordWidth-1:0] m_axis_tdata,
    input logic m_axis_tlast,
    input logic rec_taken
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // AXI4-Stream master
  a_tvalid_known :
  assert property (!$isunknown(m_axis_tvalid))
  else $error("tvalid unknown");

  a_stable :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("record changed or withdrawn before it was taken");

  a_tlast :
  assert property (m_axis_tvalid |-> m_axis_tlast == m_axis_tdata[175])
  else $error("tlast differs from the record's last bit");

  a_taken :
  assert property (rec_taken == (m_axis_tvalid && m_axis_tready))
  else $error("rec_taken does not follow the handshake");

  // output queue
  a_no_overflow :
  assert property (push |-> queue_count < 2'(QueueDepth))
  else $error("record pushed into a full output queue");

  a_no_underflow :
  assert property (pop |-> queue_count != '0)
  else $error("record taken from an empty output queue");

  a_count_bound :
  assert property (queue_count <= 2'(QueueDepth))
  else $error("output queue count %0d", queue_count);

  // records and carry
  a_failed_empty :
  assert property (push && built_failed |-> built_flips == '0 && !built_observable)
  else $error("failed record with flips");

  a_done_follows :
  assert property (commit_req |=> ##1 commit_done)
  else $error("commit_done did not follow commit_req");

  a_carry_with_done :
  assert property (carry_valid |-> commit_done)
  else $error("carry sent outside a commit");
endmodule

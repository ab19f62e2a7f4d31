// root-table lanes; a request is taken when req_valid and req_ready are high, and its response
// comes back on the same lane with its tag, in any order, and must be taken at once; a tag is
// not reused on its lane while its request is open
interface sar_uf_if #(
    parameter int unsigned LANES = sar_pkg::Lanes
);
  import sar_pkg::*;

  logic [LANES-1:0] req_valid;
  logic [LANES-1:0] req_ready;
  uf_op_e req_op[LANES];
  vertex_t req_a[LANES];
  vertex_t req_b[LANES];
  tag_t req_tag[LANES];
  peel_update_t req_peel[LANES];

  logic [LANES-1:0] rsp_valid;
  tag_t rsp_tag[LANES];
  uf_rsp_t rsp[LANES];

  modport client(
      output req_valid, req_op, req_a, req_b, req_tag, req_peel,
      input req_ready, rsp_valid, rsp_tag, rsp
  );

  modport server(
      input req_valid, req_op, req_a, req_b, req_tag, req_peel,
      output req_ready, rsp_valid, rsp_tag, rsp
  );

  modport monitor(
      input req_valid, req_op, req_a, req_b, req_tag, req_peel, req_ready, rsp_valid, rsp_tag, rsp
  );
endinterface

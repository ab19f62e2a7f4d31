// incident-edge query: one request returns all incident edges of a check vertex in one beat,
// in ascending edge address; with expand set, fresh edges become stored with their class weight
// and frozen edges are unfrozen, atomically, and rsp_edges shows the state before the update,
// except that a fresh edge's remaining field carries the class weight it was stored with
interface sar_vtx_if;
  import sar_pkg::*;

  logic req_valid;
  logic req_ready;
  coord_t req_vertex;
  logic req_expand;
  tag_t req_tag;

  logic rsp_valid;
  tag_t rsp_tag;
  incident_t rsp_edges[IncidentSlots];

  modport client(output req_valid, req_vertex, req_expand, req_tag, input req_ready, rsp_valid, rsp_tag, rsp_edges);

  modport server(input req_valid, req_vertex, req_expand, req_tag, output req_ready, rsp_valid, rsp_tag, rsp_edges);

  modport monitor(input req_valid, req_vertex, req_expand, req_tag, req_ready, rsp_valid, rsp_tag, rsp_edges);
endinterface

bind sar_graph sar_graph_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase(ctrl.phase),
    .abort(ctrl.abort),
    .clear(ctrl.clear),
    .graph_idle(ctrl.graph_idle),
    .vtx_req_valid({peel_vtx.req_valid, grow_vtx.req_valid}),
    .vtx_req_ready({peel_vtx.req_ready, grow_vtx.req_ready}),
    .vtx_req_vertex('{grow_vtx.req_vertex, peel_vtx.req_vertex}),
    .vtx_req_expand({peel_vtx.req_expand, grow_vtx.req_expand}),
    .vtx_req_tag('{grow_vtx.req_tag, peel_vtx.req_tag}),
    .vtx_rsp_valid({peel_vtx.rsp_valid, grow_vtx.rsp_valid}),
    .vtx_rsp_tag('{grow_vtx.rsp_tag, peel_vtx.rsp_tag}),
    .grow_rsp_edges(grow_vtx.rsp_edges),
    .peel_rsp_edges(peel_vtx.rsp_edges),
    .edge_req_valid({peel_edge.req_valid, grow_edge.req_valid}),
    .edge_req_ready({peel_edge.req_ready, grow_edge.req_ready}),
    .edge_req_op(
    '{
        grow_edge.req_op[0],
        grow_edge.req_op[1],
        grow_edge.req_op[2],
        grow_edge.req_op[3],
        peel_edge.req_op[0]
    }
    ),
    .edge_req_edge(
    '{
        grow_edge.req_edge[0],
        grow_edge.req_edge[1],
        grow_edge.req_edge[2],
        grow_edge.req_edge[3],
        peel_edge.req_edge[0]
    }
    ),
    .edge_req_wdata(
    '{
        grow_edge.req_wdata[0],
        grow_edge.req_wdata[1],
        grow_edge.req_wdata[2],
        grow_edge.req_wdata[3],
        peel_edge.req_wdata[0]
    }
    ),
    .edge_req_tag(
    '{
        grow_edge.req_tag[0],
        grow_edge.req_tag[1],
        grow_edge.req_tag[2],
        grow_edge.req_tag[3],
        peel_edge.req_tag[0]
    }
    ),
    .edge_rsp_valid({peel_edge.rsp_valid, grow_edge.rsp_valid}),
    .edge_rsp_tag(
    '{
        grow_edge.rsp_tag[0],
        grow_edge.rsp_tag[1],
        grow_edge.rsp_tag[2],
        grow_edge.rsp_tag[3],
        peel_edge.rsp_tag[0]
    }
    ),
    .edge_rsp_rdata(
    '{
        grow_edge.rsp_rdata[0],
        grow_edge.rsp_rdata[1],
        grow_edge.rsp_rdata[2],
        grow_edge.rsp_rdata[3],
        peel_edge.rsp_rdata[0]
    }
    ),
    .request(request),
    .grant(grant),
    .need(need),
    .issue_valid(issue_valid),
    .reserved(bank_reserved),
    .write_busy(write_busy)
);

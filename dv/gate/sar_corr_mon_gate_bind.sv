// The netlist has no interfaces and need not keep the names of the nets between the units, so the
// monitor reads the signals at the unit ports, which synthesis keeps.
bind sar_ufd sar_corr_mon_gate u_corr_mon_gate (
    .clk(clk),
    .rst_n(rst_n),
    .corr_valid(u_peel.\corr.valid ),
    .corr_edge_ref(u_peel.\corr.edge_ref ),
    .carry_valid(u_commit.\carry.valid ),
    .carry_mask(u_commit.\carry.mask ),
    .phase(u_seq.\ctrl.phase ),
    .open(u_seq.\ctrl.open ),
    .peel_start(u_seq.\ctrl.peel_start ),
    .abort(u_seq.\ctrl.abort ),
    .commit_req(u_seq.\ctrl.commit_req ),
    .rec_failed(u_seq.\ctrl.rec_failed ),
    .rec_cause(u_seq.\ctrl.rec_cause ),
    .top_open(u_seq.\ctrl.top_open ),
    .last_round(u_seq.\ctrl.last_round )
);

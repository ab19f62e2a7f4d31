bind sar_rfs_event sar_rfs_event_props u_event_props (
    .clk(clk),
    .rst_n(rst_n),
    .push(events.push),
    .port(events.port),
    .mask(events.mask),
    .code(events.code),
    .event_time(events.event_time),
    .flush(events.flush),
    .timer(events.timer),
    .full(events.full),
    .empty(events.empty),
    .ev_valid(ev_valid),
    .ev_mask(ev_mask),
    .ev_code(ev_code)
);

bind sar_rfs_round sar_rfs_round_props u_round_props (
    .clk(clk),
    .rst_n(rst_n),
    .result_valid(result.valid),
    .result_qubit(result.qubit),
    .result_bit(result.bit_value),
    .push(pending.push),
    .types(pending.types),
    .deadline(pending.deadline),
    .start(pending.start),
    .flush(pending.flush),
    .timer(pending.timer),
    .room(pending.room),
    .idle(pending.idle),
    .close(close),
    .head_from_data({g_type[1].head_from_data, g_type[0].head_from_data}),
    .round({g_type[1].round, g_type[0].round}),
    .mask({g_type[1].mask_q, g_type[0].mask_q}),
    .data_mask(data_mask_q),
    .data_bits(data_bits_q)
);

bind sar_rfs_core sar_rfs_core_props u_core_props (
    .clk(clk),
    .rst_n(rst_n),
    .state(state_q),
    .issue(issue),
    .halt_error(halt_error),
    .halt_program(halt_program),
    .halt_cause(halt_cause),
    .waiting(active && waits && !head.illegal && !head.past_end),
    .stop(stop),
    .timeout(ctl.timeout),
    .event_push(events.push),
    .round_push(pending.push),
    .cond_consume(cond.consume),
    .frame_clear(frame.clear_core)
);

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

bind sar_rfs_round sar_rfs_round_queue_props u_round_queue_props (
    .clk(clk),
    .rst_n(rst_n),
    .start(pending.start),
    .close(close),
    .head_final({g_type[1].head_final, g_type[0].head_final}),
    .round({g_type[1].round, g_type[0].round}),
    .overrun(sent.overrun),
    .tvalid({m_syn_z_tvalid, m_syn_x_tvalid}),
    .tready({m_syn_z_tready, m_syn_x_tready}),
    .tdata({m_syn_z_tdata, m_syn_x_tdata})
);

bind sar_rfs_core sar_rfs_core_cursor_props u_core_cursor_props (
    .clk(clk),
    .rst_n(rst_n),
    .state(state_q),
    .start(start),
    .issue(issue),
    .adjusted(issue && timed && adjust),
    .head_valid(head_valid),
    .word(head.word),
    .early(early),
    .beyond(beyond),
    .timer(timer_q),
    .cursor(cursor_q),
    .distance_low(distance_low_q),
    .distance_carry(distance_carry_q),
    .upper(upper_q),
    .lower(lower_q)
);

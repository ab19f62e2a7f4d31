bind sar_rfs_frame sar_rfs_frame_chk u_frame_chk (
    .clk(clk),
    .rst_n(rst_n),
    .record_valid({s_rec_z_tvalid, s_rec_x_tvalid}),
    .flips({s_rec_z_tdata[DataQubits-1:0], s_rec_x_tdata[DataQubits-1:0]}),
    .record_failed({s_rec_z_tdata[RecordFailedBit], s_rec_x_tdata[RecordFailedBit]}),
    .record_rounds({
      s_rec_z_tdata[RecordRoundsLsb+:RecordRoundsWidth],
      s_rec_x_tdata[RecordRoundsLsb+:RecordRoundsWidth]
    }),
    .counted(sent.counted),
    .overrun(sent.overrun),
    .clear_core(frame.clear_core),
    .clear_apb(frame.clear_apb),
    .x_frame(frame.x_frame),
    .z_frame(frame.z_frame),
    .invalid(frame.invalid),
    .current(frame.current),
    .sent_x(frame.sent_x),
    .covered_x(frame.covered_x),
    .sent_z(frame.sent_z),
    .covered_z(frame.covered_z),
    .records(counters.records),
    .failed(counters.failed),
    .invalid_set(counters.invalid_set)
);

// Bind statement of the lnt_chan_seq checker, simulation only

bind lnt_chan_seq lnt_chan_seq_chk u_chan_seq_chk (
    .clk                 (clk_core),
    .rst_n               (rst_core_n),
    .disc_valid          (disc.valid),
    .disc_ready          (disc.ready),
    .disc                (disc.disc),
    .req_valid           (loop_req.valid),
    .req_ready           (loop_req.ready),
    .req                 (loop_req.req),
    .decision_push       (decision_valid),
    .decision_room       (decision_ready),
    .head_valid          (head_valid),
    .payload_valid       (payload_valid),
    .single_epoch        (seqctl.single_epoch),
    .pilot_confirmed     (seqctl.pilot_confirmed),
    .stop                (chanctl.stop),
    .status              (status),
    .mode                (mode),
    .event_set           (event_set),
    .enables             (u_regs.enables_q),
    .chan_event          (events.chan_event),
    .phase_wr_valid      (phase_wr.valid),
    .phase_wr_channel    (phase_wr.channel),
    .phase_wr_nh         (phase_wr.nh),
    .phase_wr_phase_valid(phase_wr.phase_valid),
    .phase_wr_offset     (phase_wr.offset)
);

// Bind statements of the NCO and DMA covergroups and the exactly-once
// checker, simulation only

bind lnt_nco_lane lnt_nco_cov u_nco_cov (
    .clk   (clk),
    .rst_n (rst_n),
    .dump  (dump),
    .mode  (s1_context.mode),
    .epochs(s1_context.epochs_cur)
);

bind lnt_dma lnt_dma_cov u_dma_cov (
    .clk        (clk_core),
    .rst_n      (rst_core_n),
    .burst_go   (u_plan.burst_go),
    .last       (u_plan.last),
    .wrap       (u_plan.wrap),
    .at_boundary(u_plan.boundary_beats == u_plan.beats),
    .at_limit   (u_plan.burst_limit == u_plan.beats),
    .drop_go    (u_plan.drop_go),
    .room       (u_plan.room),
    .in_range   (u_plan.in_range_q),
    .stopped    (u_plan.ring_stopped[u_plan.ring_q]),
    .resp_error (ring_resp_error)
);

bind lnt_nco lnt_nco_once_chk u_once_chk (
    .clk          (clk_core),
    .rst_n        (rst_core_n),
    .take         (take),
    .take_index   (smp.sample.index),
    .round_index  (round_index),
    .slot_valid   (slot.valid),
    .slot_record  (slot.slot),
    .gen          (gen),
    .gen_bump     (gen_bump),
    .running      (running),
    .armed        (armed),
    .start_index  (start_index),
    .started_valid(started_valid),
    .started_slot (started_slot),
    .go_valid     (go_valid),
    .go_channel   (go_channel),
    .ctx_wr_grant (ctx_wr_grant),
    .wb_write     (wb_write),
    .wb_slot      (wb_slot)
);

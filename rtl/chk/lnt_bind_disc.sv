// Bind statement of the lnt_disc checker, simulation only

bind lnt_disc lnt_disc_chk u_disc_chk (
    .clk             (clk_core),
    .rst_n           (rst_core_n),
    .intg_valid      (intg.valid),
    .intg_ready      (intg.ready),
    .intg            (intg.intg),
    .disc_valid      (disc.valid),
    .disc_ready      (disc.ready),
    .disc            (disc.disc),
    .single_epoch    (seqctl.single_epoch),
    .pilot_confirmed (seqctl.pilot_confirmed),
    .seq_busy        (disc.seq_busy),
    .start           (start),
    .held            (held),
    .phase           (phase_q),
    .busy            (busy_q),
    .lock_shift      (lock_shift),
    .cordic_in_valid (cordic_valid),
    .cordic_out_valid(result_valid),
    .cordic_out_slot (result_id.slot),
    .front_issue     (front_q[AT_PROMPT_B1I] || front_q[AT_EARLY] || front_q[AT_LATE] ||
                      front_q[AT_FLL] || front_q[AT_PROMPT_PILOT] || front_q[AT_FLL_LONG]),
    .dll_issue       (dll_issue_q),
    .pll_metric_issue(pll_metric_valid),
    .sc_metric_issue (sc_metric_valid),
    .cn0_valid       (cn0_valid),
    .cn0_slot        (cn0_slot)
);

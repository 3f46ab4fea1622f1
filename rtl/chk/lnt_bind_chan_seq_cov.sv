// Bind statement of the sequencer covergroups, simulation only

bind lnt_chan_seq lnt_chan_seq_cov u_state_cov (
    .clk  (clk_core),
    .rst_n(rst_core_n),
    .state(chstat.state)
);

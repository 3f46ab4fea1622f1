// Bind statement of the handoff arithmetic checker, simulation only

bind lnt_chan_seq_handoff lnt_chan_seq_handoff_chk u_handoff_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start_valid(start_valid),
    .start_ready(start_ready),
    .result(result),
    .mode(mode),
    .f_sc(f_sc),
    .index(index),
    .done_valid(done_valid),
    .done_ready(done_ready),
    .start(start)
);

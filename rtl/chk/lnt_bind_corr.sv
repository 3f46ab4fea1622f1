// Bind statements of the lnt_corr checkers, simulation only

bind lnt_corr_engine lnt_corr_chk #(
    .ENGINE      (ENGINE),
    .PUSH_LATENCY(STAGES)
) u_corr_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_active   (in_slot.active),
    .in_slot     (in_slot.slot),
    .in_channel  (in_slot.channel),
    .in_load     (in_slot.load),
    .in_push     (in_slot.push),
    .in_last     (in_slot.push_last),
    .in_parity   (in_slot.push_parity),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_psum    (out_psum),
    .overflow    (overflow),
    .write_valid (valid_q[WRITE_STAGE]),
    .write_slot  (write_control.slot),
    .write_load  (write_control.load),
    .push_request(push_request),
    .push_last   (push_entry.last),
    .push_parity (push_entry.parity),
    .push_lost   (push_entry.lost),
    .fifo_ready  (fifo_ready)
);

// Partial-sum FIFO of each engine
bind lnt_corr_fifo lnt_fifo_chk #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .READ_LATENCY(0)
) u_fifo_chk (
    .wr_clk  (clk),
    .wr_rst_n(rst_n),
    .wr_push (write),
    .wr_data (wr_data),
    .rd_clk  (clk),
    .rd_rst_n(rst_n),
    .rd_flush(1'b0),
    .rd_pop  (read),
    .rd_data (rd_data)
);

// Bind statements of the lnt_smp_in checkers, simulation only

bind lnt_smp_in lnt_smp_in_chk u_smp_in_chk (
    .clk_smp          (clk_smp),
    .rst_smp_n        (rst_smp_n),
    .clk_core         (clk_core),
    .rst_core_n       (rst_core_n),
    .time_mark        (time_mark),
    .out_valid        (out_valid),
    .out_ready        (out_ready),
    .out_sample       (out_sample),
    .req_valid        (reg_bus.req_valid),
    .req_ready        (reg_bus.req_ready),
    .rsp_valid        (reg_bus.rsp_valid),
    .rsp_error        (reg_bus.rsp_error),
    .rsp_rdata        (reg_bus.rsp_rdata),
    .link_ready       (link_ready),
    .link_flushing    (link_flushing),
    .link_lost        (link_lost),
    .fifo_pop         (fifo_rd_pop),
    .fifo_overflow_inc(events.fifo_overflow),
    .sample_gap_inc   (events.sample_gap),
    .blanked_inc      (events.blanked),
    .tmark_busy       (tmark_busy),
    .tmark_arm        (tmark_arm)
);

// Sample FIFO across the clock domains
bind lnt_smp_fifo lnt_fifo_chk #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .READ_LATENCY(1)
) u_fifo_chk (
    .wr_clk  (clk_smp),
    .wr_rst_n(rst_smp_n),
    .wr_push (wr_written),
    .wr_data (wr_data),
    .rd_clk  (clk_core),
    .rd_rst_n(rst_core_n),
    .rd_flush(core_state_q == CORE_FLUSH),
    .rd_pop  (pop),
    .rd_data (rd_data)
);

// Output queue of the conditioning pipeline
bind lnt_smp_cond lnt_fifo_chk #(
    .WIDTH       ($bits(sample_t)),
    .DEPTH       (QUEUE_DEPTH),
    .READ_LATENCY(0)
) u_queue_chk (
    .wr_clk  (clk),
    .wr_rst_n(rst_n),
    .wr_push (queue_push),
    .wr_data (queue_entry),
    .rd_clk  (clk),
    .rd_rst_n(rst_n),
    .rd_flush(1'b0),
    .rd_pop  (queue_pop),
    .rd_data (out_sample)
);

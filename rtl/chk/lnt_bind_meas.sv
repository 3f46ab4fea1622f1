// Bind statements of the lnt_meas checkers, simulation only

bind lnt_meas lnt_meas_chk u_meas_chk (
    .clk              (clk_core),
    .rst_n            (rst_core_n),
    .latch_epoch      (latch.epoch),
    .latch_epoch_index(latch.epoch_index),
    .latch_missed     (latch.missed),
    .latch_pending    (latch.pending),
    .latch_reader_busy(latch.reader_busy),
    .latch_rd_en      (latch.rd_en),
    .latch_rd_channel (latch.rd_channel),
    .latch_rd_valid   (latch.rd_valid),
    .latch_rd_data    (latch.rd_data),
    .latch_done       (latch.done),
    .rec_valid        (rec.valid),
    .rec_ready        (rec.ready),
    .rec              (rec.rec),
    .busy             (busy),
    .enable           (enable),
    .meas_overrun     (events.meas_overrun),
    .meas_epoch       (events.meas_epoch)
);

// Output buffer of the record stage
bind lnt_meas_emit lnt_fifo_chk #(
    .WIDTH       ($bits(record)),
    .DEPTH       (BUFFER_DEPTH),
    .READ_LATENCY(0)
) u_buffer_chk (
    .wr_clk  (clk),
    .wr_rst_n(rst_n),
    .wr_push (push),
    .wr_data (record),
    .rd_clk  (clk),
    .rd_rst_n(rst_n),
    .rd_flush(1'b0),
    .rd_pop  (pop),
    .rd_data (rec.rec)
);

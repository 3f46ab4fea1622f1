// Bind statements of the lnt_acq checkers, simulation only

bind lnt_acq lnt_acq_chk u_acq_chk (
    .clk(clk_core),
    .rst_n(rst_core_n),
    .push(push),
    .pending(search.pending),
    .cancel(search.cancel),
    .take(search.take),
    .queue_valid(u_queue.valid_q),
    .host_total(host_total),
    .result_count(result_count),
    .pop_request(pop_request),
    .head_host(head.host),
    .head_channel(head.channel),
    .busy(busy),
    .host_result_valid(host_result_valid),
    .seq_result_valid(seq_result_valid),
    .seq_result_channel(seq_result.channel),
    .chip_req_valid(chips.req_valid),
    .chip_req_ready(chips.req_ready),
    .chip_req_entry(chips.req_entry),
    .chip_req_chip(chips.req_chip),
    .copy_busy(copy_busy),
    .chip_rsp_valid(chips.rsp_valid),
    .snap_wr_valid(snap_wr_valid),
    .snap_rd_enable(snap_rd_enable),
    .pass_start(pass_start),
    .replay_busy(replay_busy),
    .preload_start(preload_start),
    .preload_busy(preload_busy),
    .load_live(load_live),
    .shift_live(shift_live),
    .live_cur_valid   (u_replica.live_sel_q ? u_replica.g_feed[1].u_feed.cur_valid_q :
                                              u_replica.g_feed[0].u_feed.cur_valid_q),
    .live_word_change (u_replica.live_sel_q ? u_replica.g_feed[1].u_feed.word_change :
                                              u_replica.g_feed[0].u_feed.word_change),
    .live_next_valid  (u_replica.live_sel_q ? u_replica.g_feed[1].u_feed.next_valid_q :
                                              u_replica.g_feed[0].u_feed.next_valid_q),
    .bank_load(bank_load),
    .draining(u_noncoh.draining_q),
    .cand_valid(cand_valid),
    .peak_valid(u_peak.ent_valid_q)
);

// Result FIFO contents against a scoreboard
bind lnt_acq_results lnt_fifo_chk #(
    .WIDTH       ($bits(host_result_t)),
    .DEPTH       (RESULT_DEPTH),
    .READ_LATENCY(0)
) u_results_chk (
    .wr_clk  (clk),
    .wr_rst_n(rst_n),
    .wr_push (push),
    .wr_data (push_result),
    .rd_clk  (clk),
    .rd_rst_n(rst_n),
    .rd_flush(1'b0),
    .rd_pop  (do_pop),
    .rd_data (head)
);

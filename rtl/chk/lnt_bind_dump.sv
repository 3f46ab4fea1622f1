// Bind statements of the lnt_dump checkers, simulation only

bind lnt_dump lnt_dump_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .LEVEL_W    (LEVEL_W)
) u_dump_chk (
    .clk                 (clk_core),
    .rst_n               (rst_core_n),
    .psum_valid          (psum.valid),
    .psum_ready          (psum.ready),
    .psum                (psum.psum),
    .start_valid         (start.req_valid),
    .start_channel       (start.req_channel),
    .start_gen           (start.req_gen),
    .dump_ack            (start.dump_ack),
    .intg_valid          (intg.valid),
    .intg_ready          (intg.ready),
    .intg                (intg.intg),
    .rec_valid           (dump_rec.valid),
    .rec_ready           (dump_rec.ready),
    .rec                 (dump_rec.intg),
    .sym_valid           (sym.valid),
    .sym_ready           (sym.ready),
    .sym                 (sym.sym),
    .sec_req_valid       (sec_port.req_valid),
    .sec_req_ready       (sec_port.req_ready),
    .sec_req_entry       (sec_port.req_entry),
    .sec_req_chip        (sec_port.req_chip),
    .sec_rsp_valid       (sec_port.rsp_valid),
    .dumpq_overflow      (events.dumpq_overflow),
    .stale_drop          (events.stale_drop_dump),
    .write_valid         (u_accum.u_sum.w_valid),
    .write_init          (u_accum.u_sum.w_init),
    .write_channel       (u_accum.u_sum.w_channel),
    .write_gen           (u_accum.u_sum.w_gen),
    .write_end_epoch     (u_accum.u_sum.w_end_epoch),
    .queue_push          (intg_push),
    .queue_record        (intg_record),
    .queue_overflow      (queue_overflow),
    .queue_level         (intg_level),
    .queue_drop          (intg_load_drop),
    .queue_drop_channel  (intg_load.channel),
    .load_valid          (intg_load_valid),
    .load_channel        (intg_load.channel),
    .head_valid          (head_valid),
    .head_leave          (head_leave),
    .head_channel        (head_record.channel),
    .chan_cfg            (cfg.chan),
    .phase_wr_valid      (phase_wr.valid),
    .phase_wr_channel    (phase_wr.channel),
    .phase_wr_nh         (phase_wr.nh),
    .phase_wr_phase_valid(phase_wr.phase_valid),
    .phase_wr_offset     (phase_wr.offset),
    .host_sec_write      (u_regs.host_sec_write),
    .host_nh_write       (u_regs.host_nh_write),
    .host_channel        (u_regs.channel),
    .host_phase_valid    (u_regs.write_valid),
    .host_sec_offset     (u_regs.write_sec_offset),
    .host_nh_offset      (u_regs.write_nh_offset),
    .nh_valid            (phase.nh_valid),
    .nh_offset           (phase.nh_offset),
    .sec_valid           (phase.sec_valid),
    .sec_offset          (phase.sec_offset)
);

// Dump and symbol queues; a drop at the head counts as a read of the RAM
bind lnt_dump_queue lnt_fifo_chk #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .READ_LATENCY(1)
) u_queue_chk (
    .wr_clk  (clk),
    .wr_rst_n(rst_n),
    .wr_push (push),
    .wr_data (push_data),
    .rd_clk  (clk),
    .rd_rst_n(rst_n),
    .rd_flush(1'b0),
    .rd_pop  (read_issue),
    .rd_data (load_data)
);

// Rows of the NCO words between their close in lnt_nco and the read in lnt_dump
bind lnt_top lnt_words_chk u_words_chk (
    .clk         (clk_core),
    .rst_n       (rst_core_n),
    .write       (u_nco.u_words.write),
    .write_slot  (u_nco.u_words.write_slot),
    .write_parity(u_nco.u_words.write_parity),
    .write_words (u_nco.u_words.write_words),
    .slot_valid  (nco_slots.valid),
    .slot_record (nco_slots.slot),
    .read        (u_dump.u_accum.u_sum.words_read),
    .read_channel(u_dump.u_accum.u_sum.words_channel),
    .read_parity (u_dump.u_accum.u_sum.words_parity),
    .read_gen    (u_dump.u_accum.u_sum.f_tag.gen),
    .read_epoch  (u_dump.u_accum.u_sum.f_tag.epoch),
    .read_words  (u_dump.u_accum.u_sum.words)
);

// Bind statement of the lnt_dma checker, simulation only

bind lnt_dma lnt_dma_chk #(
    .AXI_ID_W  (AXI_ID_W),
    .AXI_LEN_W (AXI_LEN_W),
    .AXI_STRB_W(AXI_STRB_W)
) u_dma_chk (
    .clk       (clk_core),
    .rst_n     (rst_core_n),
    .meas_valid(meas_rec.valid),
    .meas_ready(meas_rec.ready),
    .meas      (meas_rec.rec),
    .sym_valid (sym.valid),
    .sym_ready (sym.ready),
    .sym       (sym.sym),
    .dump_valid(dump_rec.valid),
    .dump_ready(dump_rec.ready),
    .dump      (dump_rec.intg),
    .format_ack(u_format.done_q),
    .format_end(u_format.busy_q && (!u_format.keep_q || u_format.word_q == u_format.last_word_q)),
    .awvalid   (m_axi_awvalid),
    .awready   (m_axi_awready),
    .awid      (m_axi_awid),
    .awaddr    (m_axi_awaddr),
    .awlen     (m_axi_awlen),
    .awsize    (m_axi_awsize),
    .awburst   (m_axi_awburst),
    .awcache   (m_axi_awcache),
    .awprot    (m_axi_awprot),
    .wvalid    (m_axi_wvalid),
    .wready    (m_axi_wready),
    .wdata     (m_axi_wdata),
    .wstrb     (m_axi_wstrb),
    .wlast     (m_axi_wlast),
    .bready    (m_axi_bready),
    .sample    (sample),
    .ring_base (ring_base),
    .ring_size (ring_size),
    .max_len   (u_regs.axi_cfg.max_len),
    .beat_limit(burst_limit),
    .aw_push   (aw_push),
    .aw_ring   (aw_cmd.ring),
    .aw_addr   (aw_cmd.addr),
    .aw_len    (aw_cmd.len),
    .fifo_level(u_recfifo.level_q),
    .fifo_peak (u_recfifo.peak_q),
    .peak_clear(peak_clear),
    .word_valid(word_valid),
    .word_data (word_data),
    .read_issue(read_issue),
    .skip      (skip),
    .skip_words(skip_words),
    .read_data (read_data)
);

// Address, write-data and response-tracking queues
bind lnt_dma_queue lnt_fifo_chk #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .READ_LATENCY(0)
) u_queue_chk (
    .wr_clk  (clk),
    .wr_rst_n(rst_n),
    .wr_push (push),
    .wr_data (push_data),
    .rd_clk  (clk),
    .rd_rst_n(rst_n),
    .rd_flush(1'b0),
    .rd_pop  (pop),
    .rd_data (head)
);

// Bind statements of the checkers, simulation only

bind lnt_axil_slave lnt_axil_chk u_axil_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awprot(s_axil_awprot),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arprot(s_axil_arprot),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .write_hold(write_hold)
);

// Register buses of lnt_regs, the host side and every unit window
bind lnt_regs lnt_reg_if_chk u_host_bus_chk (
    .clk(clk_core),
    .rst_n(rst_core_n),
    .req_valid(host_bus.req_valid),
    .req_ready(host_bus.req_ready),
    .req_write(host_bus.req_write),
    .req_addr(host_bus.req_addr),
    .req_wdata(host_bus.req_wdata),
    .req_wstrb(host_bus.req_wstrb),
    .rsp_valid(host_bus.rsp_valid),
    .rsp_rdata(host_bus.rsp_rdata),
    .rsp_error(host_bus.rsp_error)
);

bind lnt_regs lnt_reg_if_chk u_smp_bus_chk (
    .clk(clk_core),
    .rst_n(rst_core_n),
    .req_valid(smp_bus.req_valid),
    .req_ready(smp_bus.req_ready),
    .req_write(smp_bus.req_write),
    .req_addr(smp_bus.req_addr),
    .req_wdata(smp_bus.req_wdata),
    .req_wstrb(smp_bus.req_wstrb),
    .rsp_valid(smp_bus.rsp_valid),
    .rsp_rdata(smp_bus.rsp_rdata),
    .rsp_error(smp_bus.rsp_error)
);

bind lnt_regs lnt_reg_if_chk u_code_bus_chk (
    .clk(clk_core),
    .rst_n(rst_core_n),
    .req_valid(code_bus.req_valid),
    .req_ready(code_bus.req_ready),
    .req_write(code_bus.req_write),
    .req_addr(code_bus.req_addr),
    .req_wdata(code_bus.req_wdata),
    .req_wstrb(code_bus.req_wstrb),
    .rsp_valid(code_bus.rsp_valid),
    .rsp_rdata(code_bus.rsp_rdata),
    .rsp_error(code_bus.rsp_error)
);

bind lnt_regs lnt_reg_if_chk u_dump_bus_chk (
    .clk(clk_core),
    .rst_n(rst_core_n),
    .req_valid(dump_bus.req_valid),
    .req_ready(dump_bus.req_ready),
    .req_write(dump_bus.req_write),
    .req_addr(dump_bus.req_addr),
    .req_wdata(dump_bus.req_wdata),
    .req_wstrb(dump_bus.req_wstrb),
    .rsp_valid(dump_bus.rsp_valid),
    .rsp_rdata(dump_bus.rsp_rdata),
    .rsp_error(dump_bus.rsp_error)
);

bind lnt_regs lnt_reg_if_chk u_disc_bus_chk (
    .clk(clk_core),
    .rst_n(rst_core_n),
    .req_valid(disc_bus.req_valid),
    .req_ready(disc_bus.req_ready),
    .req_write(disc_bus.req_write),
    .req_addr(disc_bus.req_addr),
    .req_wdata(disc_bus.req_wdata),
    .req_wstrb(disc_bus.req_wstrb),
    .rsp_valid(disc_bus.rsp_valid),
    .rsp_rdata(disc_bus.rsp_rdata),
    .rsp_error(disc_bus.rsp_error)
);

bind lnt_regs lnt_reg_if_chk u_loop_bus_chk (
    .clk(clk_core),
    .rst_n(rst_core_n),
    .req_valid(loop_bus.req_valid),
    .req_ready(loop_bus.req_ready),
    .req_write(loop_bus.req_write),
    .req_addr(loop_bus.req_addr),
    .req_wdata(loop_bus.req_wdata),
    .req_wstrb(loop_bus.req_wstrb),
    .rsp_valid(loop_bus.rsp_valid),
    .rsp_rdata(loop_bus.rsp_rdata),
    .rsp_error(loop_bus.rsp_error)
);

bind lnt_regs lnt_reg_if_chk u_seq_bus_chk (
    .clk(clk_core),
    .rst_n(rst_core_n),
    .req_valid(seq_bus.req_valid),
    .req_ready(seq_bus.req_ready),
    .req_write(seq_bus.req_write),
    .req_addr(seq_bus.req_addr),
    .req_wdata(seq_bus.req_wdata),
    .req_wstrb(seq_bus.req_wstrb),
    .rsp_valid(seq_bus.rsp_valid),
    .rsp_rdata(seq_bus.rsp_rdata),
    .rsp_error(seq_bus.rsp_error)
);

bind lnt_regs lnt_reg_if_chk u_meas_bus_chk (
    .clk(clk_core),
    .rst_n(rst_core_n),
    .req_valid(meas_bus.req_valid),
    .req_ready(meas_bus.req_ready),
    .req_write(meas_bus.req_write),
    .req_addr(meas_bus.req_addr),
    .req_wdata(meas_bus.req_wdata),
    .req_wstrb(meas_bus.req_wstrb),
    .rsp_valid(meas_bus.rsp_valid),
    .rsp_rdata(meas_bus.rsp_rdata),
    .rsp_error(meas_bus.rsp_error)
);

bind lnt_regs lnt_reg_if_chk u_acq_bus_chk (
    .clk(clk_core),
    .rst_n(rst_core_n),
    .req_valid(acq_bus.req_valid),
    .req_ready(acq_bus.req_ready),
    .req_write(acq_bus.req_write),
    .req_addr(acq_bus.req_addr),
    .req_wdata(acq_bus.req_wdata),
    .req_wstrb(acq_bus.req_wstrb),
    .rsp_valid(acq_bus.rsp_valid),
    .rsp_rdata(acq_bus.rsp_rdata),
    .rsp_error(acq_bus.rsp_error)
);

bind lnt_regs lnt_reg_if_chk u_dma_bus_chk (
    .clk(clk_core),
    .rst_n(rst_core_n),
    .req_valid(dma_bus.req_valid),
    .req_ready(dma_bus.req_ready),
    .req_write(dma_bus.req_write),
    .req_addr(dma_bus.req_addr),
    .req_wdata(dma_bus.req_wdata),
    .req_wstrb(dma_bus.req_wstrb),
    .rsp_valid(dma_bus.rsp_valid),
    .rsp_rdata(dma_bus.rsp_rdata),
    .rsp_error(dma_bus.rsp_error)
);

bind lnt_regs lnt_reg_if_chk u_nco_bus_chk (
    .clk(clk_core),
    .rst_n(rst_core_n),
    .req_valid(nco_bus.req_valid),
    .req_ready(nco_bus.req_ready),
    .req_write(nco_bus.req_write),
    .req_addr(nco_bus.req_addr),
    .req_wdata(nco_bus.req_wdata),
    .req_wstrb(nco_bus.req_wstrb),
    .rsp_valid(nco_bus.rsp_valid),
    .rsp_rdata(nco_bus.rsp_rdata),
    .rsp_error(nco_bus.rsp_error)
);

bind lnt_reg_counter lnt_reg_counter_chk #(
    .WIDTH(WIDTH),
    .INC_W(INC_W),
    .LOW_W(LOW_W)
) u_counter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .inc(inc),
    .carry(carry),
    .high(high),
    .high_plus_one(high_plus_one),
    .high_full(high_full),
    .value(value)
);

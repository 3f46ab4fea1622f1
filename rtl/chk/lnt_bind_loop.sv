// Bind statements of the lnt_loop checker, simulation only

bind lnt_loop lnt_loop_chk u_loop_chk (
    .clk(clk_core),
    .rst_n(rst_core_n),
    .req_valid(req.valid),
    .req_ready(req.ready),
    .req(req.req),
    .shadow_valid(shadow.valid),
    .shadow_ready(shadow.ready),
    .shadow_write(shadow.write),
    .start_valid(start.req_valid),
    .start_channel(start.req_channel),
    .start_gen(start.req_gen),
    .start_mode(start.req_mode),
    .start_b1c_freq(start.req_b1c_freq),
    .start_b1i_freq(start.req_b1i_freq),
    .loop_ack(start.loop_ack),
    .stale_drop(events.stale_drop_loop),
    .ram_rd_en(ram_rd_en),
    .ram_rd_addr(ram_rd_addr),
    .ram_wr_en(ram_wr_en),
    .ram_wr_addr(ram_wr_addr),
    .ram_wr_gen(ram_wr_data.gen),
    .ram_wr_mode(ram_wr_data.mode),
    .ram_wr_v(ram_wr_data.v),
    .ram_wr_integrators({
      ram_wr_data.a, ram_wr_data.u, ram_wr_data.z, ram_wr_data.pullin_sum, ram_wr_data.pullin_count
    }),
    .run(u_seq.run),
    .load_en(load_en),
    .a_sel(uop.a_sel),
    .a_reg(uop.a_reg),
    .issue_valid(issue_valid),
    .issue(issue),
    .mac_idle(mac_idle),
    .update_take(update_take)
);

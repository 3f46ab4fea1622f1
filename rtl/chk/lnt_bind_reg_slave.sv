// Bind statement of the register-slave cell checker, simulation only

bind lnt_reg_slave lnt_reg_slave_chk u_slave_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .access   (access),
    .error    (error),
    .hold     (hold),
    .stall    (stall),
    .held_q   (held_q),
    .held_done(held_done),
    .req_ready(reg_bus.req_ready),
    .rsp_valid(reg_bus.rsp_valid)
);

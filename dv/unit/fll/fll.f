rtl/lnt_pkg.sv
rtl/lnt_disc_pkg.sv
rtl/lnt_reg_if.sv
rtl/lnt_reg_slave.sv
rtl/lnt_intg_if.sv
rtl/lnt_disc_if.sv
rtl/lnt_seqctl_if.sv
rtl/lnt_psum_if.sv
rtl/lnt_chip_req_if.sv
rtl/lnt_ram_1r1w.sv
rtl/lnt_dump_fll.sv
rtl/lnt_dump_sec.sv
rtl/lnt_dump_sum.sv
rtl/lnt_dump_accum.sv
rtl/lnt_disc_regs.sv
rtl/lnt_disc_cordic.sv
rtl/lnt_disc_fll.sv
rtl/lnt_disc_add.sv
rtl/lnt_disc_power.sv
rtl/lnt_disc_log.sv
rtl/lnt_disc_lock.sv
rtl/lnt_disc.sv
rtl/chk/lnt_disc_chk.sv
rtl/chk/lnt_bind_disc.sv
dv/unit/fll/lnt_fll_tb.sv

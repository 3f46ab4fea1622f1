rtl/lnt_pkg.sv
rtl/lnt_reg_if.sv
rtl/lnt_smp_if.sv
rtl/lnt_cfg_if.sv
rtl/lnt_event_if.sv
rtl/lnt_chip_req_if.sv
rtl/lnt_intg_if.sv
rtl/lnt_latch_if.sv
rtl/lnt_phase_if.sv
rtl/lnt_psum_if.sv
rtl/lnt_seqctl_if.sv
rtl/lnt_shadow_if.sv
rtl/lnt_slot_if.sv
rtl/lnt_start_if.sv
rtl/lnt_sym_if.sv
rtl/lnt_sync.sv
rtl/lnt_ram_1p.sv
rtl/lnt_ram_1r1w.sv
rtl/lnt_smp_fifo.sv
rtl/lnt_smp_cond.sv
rtl/lnt_smp_hist.sv
rtl/lnt_smp_tmark.sv
rtl/lnt_smp_in.sv
rtl/lnt_reg_counter.sv
rtl/lnt_reg_chcfg.sv
rtl/lnt_axil_slave.sv
rtl/lnt_regs.sv
rtl/lnt_top.sv

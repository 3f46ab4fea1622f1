rtl/lnt_pkg.sv
rtl/lnt_acq_pkg.sv
rtl/lnt_smp_if.sv
rtl/lnt_cfg_if.sv
rtl/lnt_reg_if.sv
rtl/lnt_reg_slave.sv
rtl/lnt_chip_req_if.sv
rtl/lnt_search_if.sv
rtl/lnt_shadow_if.sv
rtl/lnt_event_if.sv
rtl/lnt_ram_1p.sv
rtl/lnt_ram_1r1w.sv
rtl/lnt_acq_regs.sv
rtl/lnt_acq_queue.sv
rtl/lnt_acq_results.sv
rtl/lnt_acq_front.sv
rtl/lnt_acq_feed.sv
rtl/lnt_acq_replica.sv
rtl/lnt_acq_replay.sv
rtl/lnt_acq_corr.sv
rtl/lnt_acq_noncoh.sv
rtl/lnt_acq_peak.sv
rtl/lnt_acq_align.sv
rtl/lnt_acq_ctrl.sv
rtl/lnt_acq.sv
rtl/chk/lnt_reg_if_chk.sv
rtl/chk/lnt_fifo_chk.sv
rtl/chk/lnt_acq_chk.sv
rtl/chk/lnt_bind_acq.sv
dv/unit/acq/lnt_acq_tb.sv

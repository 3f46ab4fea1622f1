rtl/lnt_pkg.sv
rtl/lnt_chan_seq_pkg.sv
rtl/lnt_reg_if.sv
rtl/lnt_reg_slave.sv
rtl/lnt_cfg_if.sv
rtl/lnt_event_if.sv
rtl/lnt_disc_if.sv
rtl/lnt_loop_req_if.sv
rtl/lnt_shadow_if.sv
rtl/lnt_start_if.sv
rtl/lnt_seqctl_if.sv
rtl/lnt_chanctl_if.sv
rtl/lnt_chstat_if.sv
rtl/lnt_phase_wr_if.sv
rtl/lnt_phase_if.sv
rtl/lnt_search_if.sv
rtl/lnt_handoff_if.sv
rtl/lnt_ram_1r1w.sv
rtl/lnt_corr_fifo.sv
rtl/lnt_chan_seq_regs.sv
rtl/lnt_chan_seq_pipe.sv
rtl/lnt_chan_seq_ctrl.sv
rtl/lnt_chan_seq_handoff.sv
rtl/lnt_chan_seq_launch.sv
rtl/lnt_chan_seq.sv
rtl/chk/lnt_chan_seq_handoff_chk.sv
rtl/chk/lnt_chan_seq_chk.sv
rtl/chk/lnt_bind_chan_seq.sv
rtl/chk/lnt_bind_chan_seq_handoff.sv
rtl/chk/lnt_chan_seq_cov.sv
rtl/chk/lnt_bind_chan_seq_cov.sv
dv/unit/seq/lnt_seq_tb.sv

rtl/chk/lnt_axil_chk.sv
rtl/chk/lnt_reg_if_chk.sv
rtl/chk/lnt_reg_slave_chk.sv
rtl/chk/lnt_reg_counter_chk.sv
rtl/chk/lnt_fifo_chk.sv
rtl/chk/lnt_smp_in_chk.sv
rtl/chk/lnt_nco_chk.sv
rtl/chk/lnt_nco_lane_chk.sv
rtl/chk/lnt_nco_regs_chk.sv
rtl/chk/lnt_code_mem_chk.sv
rtl/chk/lnt_code_prefetch_chk.sv
rtl/chk/lnt_corr_chk.sv
rtl/chk/lnt_dump_chk.sv
rtl/chk/lnt_words_chk.sv
rtl/chk/lnt_disc_chk.sv
rtl/chk/lnt_chan_seq_chk.sv
rtl/chk/lnt_loop_chk.sv
rtl/chk/lnt_meas_chk.sv
rtl/chk/lnt_dma_chk.sv
rtl/chk/lnt_chan_seq_handoff_chk.sv
rtl/chk/lnt_acq_chk.sv
rtl/chk/lnt_bind.sv
rtl/chk/lnt_bind_reg_slave.sv
rtl/chk/lnt_bind_smp.sv
rtl/chk/lnt_bind_nco.sv
rtl/chk/lnt_bind_code.sv
rtl/chk/lnt_bind_corr.sv
rtl/chk/lnt_bind_dump.sv
rtl/chk/lnt_bind_disc.sv
rtl/chk/lnt_bind_chan_seq.sv
rtl/chk/lnt_bind_loop.sv
rtl/chk/lnt_bind_meas.sv
rtl/chk/lnt_bind_dma.sv
rtl/chk/lnt_bind_chan_seq_handoff.sv
rtl/chk/lnt_bind_acq.sv
rtl/chk/lnt_nco_once_chk.sv
rtl/chk/lnt_chan_seq_cov.sv
rtl/chk/lnt_nco_cov.sv
rtl/chk/lnt_dma_cov.sv
rtl/chk/lnt_bind_cov.sv
rtl/chk/lnt_bind_chan_seq_cov.sv

rtl/lnt_pkg.sv
rtl/lnt_code_pkg.sv
rtl/lnt_reg_if.sv
rtl/lnt_smp_if.sv
rtl/lnt_cfg_if.sv
rtl/lnt_event_if.sv
rtl/lnt_slot_if.sv
rtl/lnt_psum_if.sv
rtl/lnt_words_if.sv
rtl/lnt_shadow_if.sv
rtl/lnt_latch_if.sv
rtl/lnt_chip_req_if.sv
rtl/lnt_intg_if.sv
rtl/lnt_phase_if.sv
rtl/lnt_seqctl_if.sv
rtl/lnt_start_if.sv
rtl/lnt_sym_if.sv
rtl/lnt_disc_if.sv
rtl/lnt_loop_req_if.sv
rtl/lnt_meas_rec_if.sv
rtl/lnt_chanctl_if.sv
rtl/lnt_chstat_if.sv
rtl/lnt_phase_wr_if.sv
rtl/lnt_search_if.sv
rtl/lnt_handoff_if.sv
rtl/lnt_nco_pkg.sv
rtl/lnt_disc_pkg.sv
rtl/lnt_loop_pkg.sv
rtl/lnt_chan_seq_pkg.sv
rtl/lnt_meas_pkg.sv
rtl/lnt_dma_pkg.sv
rtl/lnt_acq_pkg.sv
rtl/lnt_sync.sv
rtl/lnt_ram_1p.sv
rtl/lnt_ram_1r1w.sv
rtl/lnt_reg_slave.sv
rtl/lnt_smp_fifo.sv
rtl/lnt_smp_cond.sv
rtl/lnt_smp_hist.sv
rtl/lnt_smp_tmark.sv
rtl/lnt_smp_in.sv
rtl/lnt_nco_sched.sv
rtl/lnt_nco_lane.sv
rtl/lnt_nco_shadow.sv
rtl/lnt_nco_start.sv
rtl/lnt_nco_regs.sv
rtl/lnt_nco_latch.sv
rtl/lnt_nco_go.sv
rtl/lnt_nco_words.sv
rtl/lnt_nco.sv
rtl/lnt_code_regs.sv
rtl/lnt_code_start.sv
rtl/lnt_code_prefetch.sv
rtl/lnt_code_fill.sv
rtl/lnt_code_arb.sv
rtl/lnt_code_sec.sv
rtl/lnt_code_mem.sv
rtl/lnt_corr_wipe.sv
rtl/lnt_corr_fifo.sv
rtl/lnt_corr_engine.sv
rtl/lnt_corr.sv
rtl/lnt_dump_regs.sv
rtl/lnt_dump_sec.sv
rtl/lnt_dump_fll.sv
rtl/lnt_dump_sum.sv
rtl/lnt_dump_accum.sv
rtl/lnt_dump_queue.sv
rtl/lnt_dump.sv
rtl/lnt_disc_add.sv
rtl/lnt_disc_regs.sv
rtl/lnt_disc_cordic.sv
rtl/lnt_disc_power.sv
rtl/lnt_disc_log.sv
rtl/lnt_disc_lock.sv
rtl/lnt_disc_fll.sv
rtl/lnt_disc.sv
rtl/lnt_chan_seq_regs.sv
rtl/lnt_chan_seq_pipe.sv
rtl/lnt_chan_seq_ctrl.sv
rtl/lnt_chan_seq_handoff.sv
rtl/lnt_chan_seq_launch.sv
rtl/lnt_chan_seq.sv
rtl/lnt_loop_regs.sv
rtl/lnt_loop_rom.sv
rtl/lnt_loop_mac.sv
rtl/lnt_loop_seq.sv
rtl/lnt_loop_commit.sv
rtl/lnt_loop.sv
rtl/lnt_meas_delay.sv
rtl/lnt_meas_regs.sv
rtl/lnt_meas_emit.sv
rtl/lnt_meas.sv
rtl/lnt_dma_queue.sv
rtl/lnt_dma_regs.sv
rtl/lnt_dma_format.sv
rtl/lnt_dma_recfifo.sv
rtl/lnt_dma_plan.sv
rtl/lnt_dma_ring.sv
rtl/lnt_dma_axi.sv
rtl/lnt_dma.sv
rtl/lnt_acq_align.sv
rtl/lnt_acq_corr.sv
rtl/lnt_acq_ctrl.sv
rtl/lnt_acq_feed.sv
rtl/lnt_acq_front.sv
rtl/lnt_acq_noncoh.sv
rtl/lnt_acq_peak.sv
rtl/lnt_acq_queue.sv
rtl/lnt_acq_regs.sv
rtl/lnt_acq_replay.sv
rtl/lnt_acq_replica.sv
rtl/lnt_acq_results.sv
rtl/lnt_acq.sv
rtl/lnt_reg_counter.sv
rtl/lnt_reg_chcfg.sv
rtl/lnt_reg_global.sv
rtl/lnt_axil_slave.sv
rtl/lnt_regs.sv
rtl/lnt_top.sv

// Correlator-path monitor: hands samples, integrations, symbols and epoch latches to the host
module lnt_tb_dump_mon
  import lnt_pkg::*;
(
    input logic   clk_core,
    input logic   rst_core_n,
          lnt_smp_if    smp,
          lnt_intg_if   intg,
          lnt_sym_if    sym,
          lnt_latch_if  latch,
          lnt_seqctl_if seqctl
);
  timeunit 1ps; timeprecision 1ps;

  typedef longint unsigned wide_t;
  typedef int unsigned word_t;

  import "DPI-C" function bit lnt_tb_corr_active();
  import "DPI-C" function void lnt_tb_corr_sample(
    input longint unsigned now,
    input longint unsigned index,
    input int i,
    input int q,
    input bit epoch,
    input bit blank,
    input bit gap
  );
  import "DPI-C" function void lnt_tb_corr_sum(
    input int k,
    input int re,
    input int im
  );
  import "DPI-C" function void lnt_tb_corr_intg(
    input longint unsigned now,
    input int channel,
    input int gen,
    input int epoch,
    input int epochs,
    input bit first,
    input bit underrun,
    input bit lost,
    input longint fll_cross,
    input longint fll_dot
  );
  import "DPI-C" function void lnt_tb_corr_sym(
    input longint unsigned now,
    input int channel,
    input int gen,
    input int epoch,
    input int kind,
    input int tag,
    input int re,
    input int im
  );
  import "DPI-C" function void lnt_tb_corr_latch_entry(
    input int channel,
    input bit active,
    input int gen,
    input int unsigned b1c_phase,
    input int unsigned b1c_cycles,
    input int unsigned b1c_freq,
    input int unsigned b1i_phase,
    input int unsigned b1i_cycles,
    input int unsigned b1i_freq,
    input int unsigned frac,
    input int unsigned tick,
    input int unsigned code_freq,
    input int unsigned epoch
  );
  import "DPI-C" function void lnt_tb_corr_latch_done(
    input longint unsigned now,
    input longint unsigned index
  );
  import "DPI-C" function void lnt_tb_corr_monitor_error(input string message);

  // Delivered samples, integrations and symbols
  always @(posedge clk_core) begin : streams
    if (rst_core_n === 1'b1) begin
      if (smp.valid === 1'b1 && smp.ready === 1'b1) begin
        lnt_tb_corr_sample($time, wide_t'(smp.sample.index), int'(smp.sample.i),
                           int'(smp.sample.q), smp.sample.epoch, smp.sample.blank,
                           smp.sample.gap);
      end

      if (intg.valid === 1'b1 && intg.ready === 1'b1) begin
        if ($isunknown(intg.intg)) begin
          lnt_tb_corr_monitor_error("an integration carries unknown bits");
        end
        for (int unsigned k = 0; k < NUM_CORRELATORS; k++) begin
          lnt_tb_corr_sum(int'(k), int'(intg.intg.sum_i[k]), int'(intg.intg.sum_q[k]));
        end
        lnt_tb_corr_intg($time, int'(intg.intg.channel), int'(intg.intg.gen),
                         int'(intg.intg.epoch), int'(intg.intg.epochs), intg.intg.first,
                         intg.intg.underrun, intg.intg.lost, longint'(intg.intg.fll_cross),
                         longint'(intg.intg.fll_dot));
      end

      if (sym.valid === 1'b1 && sym.ready === 1'b1) begin
        if ($isunknown(sym.sym)) begin
          lnt_tb_corr_monitor_error("a symbol carries unknown bits");
        end
        lnt_tb_corr_sym($time, int'(sym.sym.channel), int'(sym.sym.gen), int'(sym.sym.epoch),
                        int'(sym.sym.kind), int'(sym.sym.tag), int'(sym.sym.sum_i),
                        int'(sym.sym.sum_q));
      end
    end
  end

  // Epoch latch banks, watched while lnt_meas copies them. Each answer belongs
  // to the channel read in the cycle before, and a set ends at the last channel.
  logic [INDEX_W-1:0] latch_index;
  bit latch_watching;
  bit latch_pending;
  logic [CHAN_W-1:0] latch_channel;

  initial begin : latch_watch
    latch_watching = 1'b0;
    latch_pending = 1'b0;
    forever begin
      @(posedge clk_core);
      if (rst_core_n !== 1'b1) begin
        latch_watching = 1'b0;
        latch_pending = 1'b0;
        continue;
      end
      if (latch_watching && latch_pending) begin
        if (latch.rd_valid !== 1'b1) begin
          lnt_tb_corr_monitor_error("the epoch latch bank does not answer a read");
        end else begin
          if ($isunknown(latch.rd_data.active) ||
              (latch.rd_data.active === 1'b1 && $isunknown(latch.rd_data))) begin
            lnt_tb_corr_monitor_error("an epoch latch entry carries unknown bits");
          end
          lnt_tb_corr_latch_entry(int'(latch_channel), latch.rd_data.active,
                                  int'(latch.rd_data.gen), latch.rd_data.b1c_phase,
                                  latch.rd_data.b1c_cycles, latch.rd_data.b1c_freq,
                                  latch.rd_data.b1i_phase, latch.rd_data.b1i_cycles,
                                  latch.rd_data.b1i_freq, latch.rd_data.code_frac,
                                  word_t'(latch.rd_data.code_tick), latch.rd_data.code_freq,
                                  word_t'(latch.rd_data.epoch));
          if (latch_channel == CHAN_W'(NUM_CHANNELS - 1)) begin
            lnt_tb_corr_latch_done($time, wide_t'(latch_index));
            latch_watching = 1'b0;
          end
        end
      end
      if (latch.epoch === 1'b1 && lnt_tb_corr_active()) begin
        latch_index = latch.epoch_index;
        latch_watching = 1'b1;
      end
      latch_pending = latch.rd_en === 1'b1;
      latch_channel = latch.rd_channel;
    end
  end

endmodule

bind lnt_top lnt_tb_dump_mon u_tb_dump_mon (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .smp(smp_stream),
    .intg(integrations),
    .sym(symbols),
    .latch(epoch_latch),
    .seqctl(seqctl)
);

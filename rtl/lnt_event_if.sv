// Counter increments, interrupt events and status levels from every unit to lnt_regs
interface lnt_event_if;
  import lnt_pkg::*;

  typedef logic [EVENT_INC_W-1:0] inc_t;

  // lnt_smp_in
  inc_t fifo_overflow;
  inc_t sample_gap;
  inc_t blanked;
  logic hist_ready;
  logic time_mark;
  logic smp_ready;
  logic smp_flushing;

  // lnt_code_mem
  inc_t chip_underrun;

  // lnt_corr
  inc_t psum_overflow;

  // lnt_dump
  inc_t dumpq_overflow;

  // lnt_nco
  inc_t late_update;

  // stale generation drops are met in several units
  inc_t stale_drop_nco;
  inc_t stale_drop_dump;
  inc_t stale_drop_loop;

  // lnt_meas
  inc_t meas_overrun;
  logic meas_epoch;

  // lnt_dma
  inc_t recfifo_overflow;
  inc_t meas_ring_full;
  inc_t sym_ring_full;
  inc_t dma_resp_err;
  logic meas_ring_thr;
  logic sym_ring_thr;

  // lnt_acq
  inc_t acq_refused;
  logic acq_done;

  // lnt_chan_seq
  logic chan_event;

  modport smp_in(
      output fifo_overflow,
      output sample_gap,
      output blanked,
      output hist_ready,
      output time_mark,
      output smp_ready,
      output smp_flushing
  );
  modport code_mem(output chip_underrun);
  modport corr(output psum_overflow);
  modport dump(output dumpq_overflow, output stale_drop_dump);
  modport nco(output late_update, output stale_drop_nco);
  modport loop(output stale_drop_loop);
  modport meas(output meas_overrun, output meas_epoch);
  modport dma(output recfifo_overflow, output meas_ring_full, output sym_ring_full,
              output dma_resp_err, output meas_ring_thr, output sym_ring_thr);
  modport acq(output acq_refused, output acq_done);
  modport chan_seq(output chan_event);

  modport sink(
      input fifo_overflow,
      input sample_gap,
      input blanked,
      input hist_ready,
      input time_mark,
      input smp_ready,
      input smp_flushing,
      input chip_underrun,
      input psum_overflow,
      input dumpq_overflow,
      input late_update,
      input stale_drop_nco,
      input stale_drop_dump,
      input stale_drop_loop,
      input meas_overrun,
      input meas_epoch,
      input recfifo_overflow,
      input meas_ring_full,
      input sym_ring_full,
      input dma_resp_err,
      input meas_ring_thr,
      input sym_ring_thr,
      input acq_refused,
      input acq_done,
      input chan_event
  );
endinterface

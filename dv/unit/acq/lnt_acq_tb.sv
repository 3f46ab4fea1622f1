// Unit testbench of lnt_acq: clock, reset and port wiring around the C++ bench
module lnt_acq_tb;
  timeunit 1ps; timeprecision 1ps;

  import lnt_pkg::*;

  localparam int unsigned CORE_HALF_PS = 1250;

  // Bench in C++
  import "DPI-C" function int la_start(
    input longint unsigned seed,
    input bit verbose
  );
  import "DPI-C" function int la_cycle(
    input bit rst_n,
    input bit req_ready,
    input bit rsp_valid,
    input bit rsp_error,
    input int unsigned rsp_rdata,
    input bit chip_req_valid,
    input int unsigned chip_req_entry,
    input int unsigned chip_req_chip,
    input int unsigned take,
    input bit res_valid,
    input int unsigned res_channel,
    input bit res_detected,
    input int unsigned res_code_phase,
    input int unsigned res_doppler,
    input longint unsigned res_index,
    input bit step_ok,
    input int unsigned acq_refused,
    input bit acq_done,
    output bit next_rst_n,
    output bit next_smp_valid,
    output bit next_smp_ready,
    output int unsigned next_smp_i,
    output int unsigned next_smp_q,
    output longint unsigned next_smp_index,
    output bit next_smp_gap,
    output bit next_req_valid,
    output bit next_req_write,
    output int unsigned next_req_addr,
    output int unsigned next_req_wdata,
    output int unsigned next_req_wstrb,
    output bit next_chip_req_ready,
    output bit next_chip_rsp_valid,
    output int unsigned next_chip_rsp_chips,
    output int unsigned next_cancel,
    output bit levels_changed
  );
  import "DPI-C" function void la_levels(
    output bit acq_en,
    output int unsigned f_tick,
    output int unsigned f_sc,
    output longint unsigned entry_b1i,
    output longint unsigned entry_b1c
  );
  import "DPI-C" function void la_channel(
    input  int unsigned channel,
    output int unsigned mode,
    output int unsigned code_b1i,
    output int unsigned code_pilot,
    output bit          pending,
    output bit          from_loss,
    output int unsigned d_last
  );
  import "DPI-C" function int unsigned la_errors();
  import "DPI-C" function int unsigned la_finish();

  logic clk_core;
  logic rst_core_n;

  lnt_smp_if smp ();
  lnt_cfg_if cfg ();
  lnt_reg_if reg_bus ();
  lnt_chip_req_if chips ();
  lnt_search_if search ();
  lnt_shadow_if loop_params ();
  lnt_event_if events ();

  lnt_acq u_acq (
      .clk_core   (clk_core),
      .rst_core_n (rst_core_n),
      .smp        (smp),
      .cfg        (cfg),
      .reg_bus    (reg_bus),
      .chips      (chips),
      .search     (search),
      .loop_params(loop_params),
      .events     (events)
  );

  lnt_reg_if_chk u_reg_bus_chk (
      .clk      (clk_core),
      .rst_n    (rst_core_n),
      .req_valid(reg_bus.req_valid),
      .req_ready(reg_bus.req_ready),
      .req_write(reg_bus.req_write),
      .req_addr (reg_bus.req_addr),
      .req_wdata(reg_bus.req_wdata),
      .req_wstrb(reg_bus.req_wstrb),
      .rsp_valid(reg_bus.rsp_valid),
      .rsp_rdata(reg_bus.rsp_rdata),
      .rsp_error(reg_bus.rsp_error)
  );

  // Signals of other units that lnt_acq does not read
  assign cfg.gap = 1'b0;
  assign loop_params.valid = 1'b0;
  assign loop_params.write = '0;

  // Start
  longint unsigned seed;
  int watchdog_limit;
  bit started;

  initial begin
    started = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    watchdog_limit = la_start(seed, $test$plusargs("verbose"));
    started = 1'b1;
  end

  initial begin
    clk_core = 1'b0;
    forever #(CORE_HALF_PS) clk_core = ~clk_core;
  end

  initial begin
    rst_core_n = 1'b0;
    smp.valid = 1'b0;
    smp.ready = 1'b0;
    smp.sample = '0;
    cfg.ctrl = '0;
    cfg.chan = '0;
    reg_bus.req_valid = 1'b0;
    reg_bus.req_write = 1'b0;
    reg_bus.req_addr = '0;
    reg_bus.req_wdata = '0;
    reg_bus.req_wstrb = '0;
    chips.req_ready = 1'b0;
    chips.rsp_valid = 1'b0;
    chips.rsp_chips = '0;
    chips.entry_b1i = '0;
    chips.entry_b1c = '0;
    search.pending = '0;
    search.from_loss = '0;
    search.d_last = '0;
    search.cancel = '0;
    loop_params.f_tick = '0;
    loop_params.f_sc = '0;
  end

  // Errors found by the bench end the run with a failure
  int unsigned errors_seen = 0;

  function automatic void check_bench_errors();
    int unsigned errors_now;
    errors_now = la_errors();
    if (errors_now != errors_seen) begin
      errors_seen = errors_now;
      $error("lnt_acq_tb: %0d mismatch(es) so far, see the messages above", errors_now);
    end
  endfunction

  // Levels and per-channel inputs, read from the bench when they change. Only
  // the low bits of each word reach a field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void load_levels();
    bit acq_en;
    int unsigned f_tick;
    int unsigned f_sc;
    longint unsigned entry_b1i;
    longint unsigned entry_b1c;
    int unsigned mode;
    int unsigned code_b1i;
    int unsigned code_pilot;
    bit pending;
    bit from_loss;
    int unsigned d_last;
    chan_cfg_t chan;
    la_levels(acq_en, f_tick, f_sc, entry_b1i, entry_b1c);
    cfg.ctrl <= '{dma_en: 1'b0, acq_en: acq_en, track_en: 1'b0};
    loop_params.f_tick <= f_tick;
    loop_params.f_sc <= f_sc;
    chips.entry_b1i <= entry_b1i;
    chips.entry_b1c <= entry_b1c;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      la_channel(c, mode, code_b1i, code_pilot, pending, from_loss, d_last);
      chan = '0;
      chan.mode = mode_e'(3'(mode));
      chan.code_b1i = CODE_ENTRY_W'(code_b1i);
      chan.code_pilot = CODE_ENTRY_W'(code_pilot);
      cfg.chan[c] <= chan;
      search.pending[c] <= pending;
      search.from_loss[c] <= from_loss;
      search.d_last[c] <= d_last;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One call into the bench per core edge
  /* verilator lint_off UNUSEDSIGNAL */
  bit next_rst_n;
  bit next_smp_valid;
  bit next_smp_ready;
  int unsigned next_smp_i;
  int unsigned next_smp_q;
  longint unsigned next_smp_index;
  bit next_smp_gap;
  bit next_req_valid;
  bit next_req_write;
  int unsigned next_req_addr;
  int unsigned next_req_wdata;
  int unsigned next_req_wstrb;
  bit next_chip_req_ready;
  bit next_chip_rsp_valid;
  int unsigned next_chip_rsp_chips;
  int unsigned next_cancel;
  bit levels_changed;
  /* verilator lint_on UNUSEDSIGNAL */
  longint core_cycles;

  initial core_cycles = 0;

  always @(posedge clk_core) begin : core_edge
    int finished;
    if (started) begin
      core_cycles <= core_cycles + 1;
      if (core_cycles > longint'(watchdog_limit) * 1000) begin
        $fatal(1, "lnt_acq_tb: watchdog after %0d core cycles", core_cycles);
      end

      finished = la_cycle(
        rst_core_n === 1'b1,
        reg_bus.req_ready === 1'b1,
        reg_bus.rsp_valid === 1'b1,
        reg_bus.rsp_error === 1'b1,
        reg_bus.rsp_rdata,
        chips.req_valid === 1'b1,
        32'(chips.req_entry),
        32'(chips.req_chip),
        32'(search.take),
        search.res_valid === 1'b1,
        32'(search.res.channel),
        search.res.detected === 1'b1,
        32'(search.res.code_phase),
        search.res.doppler,
        64'(search.res.index),
        search.step_ok === 1'b1,
        32'(events.acq_refused),
        events.acq_done === 1'b1,
        next_rst_n,
        next_smp_valid,
        next_smp_ready,
        next_smp_i,
        next_smp_q,
        next_smp_index,
        next_smp_gap,
        next_req_valid,
        next_req_write,
        next_req_addr,
        next_req_wdata,
        next_req_wstrb,
        next_chip_req_ready,
        next_chip_rsp_valid,
        next_chip_rsp_chips,
        next_cancel,
        levels_changed
      );

      rst_core_n <= next_rst_n;
      smp.valid <= next_smp_valid;
      smp.ready <= next_smp_ready;
      smp.sample <= '{
          i: $signed(SAMPLE_W'(next_smp_i)),
          q: $signed(SAMPLE_W'(next_smp_q)),
          index: INDEX_W'(next_smp_index),
          epoch: 1'b0,
          blank: 1'b0,
          gap: next_smp_gap
      };
      reg_bus.req_valid <= next_req_valid;
      reg_bus.req_write <= next_req_write;
      reg_bus.req_addr <= REG_ADDR_W'(next_req_addr);
      reg_bus.req_wdata <= next_req_wdata;
      reg_bus.req_wstrb <= REG_STRB_W'(next_req_wstrb);
      chips.req_ready <= next_chip_req_ready;
      chips.rsp_valid <= next_chip_rsp_valid;
      chips.rsp_chips <= next_chip_rsp_chips;
      search.cancel <= NUM_CHANNELS'(next_cancel);

      if (levels_changed) begin
        load_levels();
      end

      check_bench_errors();
      if (finished != 0) begin
        if (la_finish() != 0 && errors_seen == 0) begin
          $error("lnt_acq_tb: acq_unit failed");
        end
        $finish;
      end
    end
  end

endmodule

// Unit testbench of lnt_code_mem: clock, reset and port wiring around the C++ bench
module lnt_code_mem_tb;
  timeunit 1ps; timeprecision 1ps;

  import lnt_pkg::*;

  localparam int unsigned CORE_HALF_PS = 1250;

  // Bench in C++
  import "DPI-C" function int cm_start(
    input longint unsigned seed,
    input bit verbose
  );
  import "DPI-C" function void cm_slot_out(
    input int unsigned engine,
    input bit valid,
    input int unsigned channel,
    input int unsigned slot,
    input int unsigned gen,
    input int unsigned mode,
    input bit active,
    input int unsigned flags,
    input int unsigned push_epoch,
    input int unsigned sample_i,
    input int unsigned sample_q,
    input int unsigned carriers,
    input int unsigned b1i_e,
    input int unsigned b1i_p,
    input int unsigned b1i_l,
    input int unsigned b1c_e,
    input int unsigned b1c_p,
    input int unsigned b1c_l,
    input int unsigned chips
  );
  import "DPI-C" function void cm_slot_in(
    input int unsigned engine,
    output bit valid,
    output int unsigned channel,
    output int unsigned gen,
    output int unsigned mode,
    output bit active,
    output int unsigned flags,
    output int unsigned push_epoch,
    output int unsigned sample_i,
    output int unsigned sample_q,
    output int unsigned carriers,
    output int unsigned b1i_e,
    output int unsigned b1i_p,
    output int unsigned b1i_l,
    output int unsigned b1c_e,
    output int unsigned b1c_p,
    output int unsigned b1c_l,
    output int unsigned chips
  );
  import "DPI-C" function int cm_cycle(
    input bit rst_n,
    input bit req_ready,
    input bit rsp_valid,
    input bit rsp_error,
    input int unsigned rsp_rdata,
    input bit code_ack,
    input int unsigned b1i_ok,
    input int unsigned pilot_ok,
    input int unsigned data_ok,
    input int unsigned sec_ok,
    input bit acq_ready,
    input bit acq_rsp_valid,
    input int unsigned acq_rsp_chips,
    input bit sec_ready,
    input bit sec_rsp_valid,
    input int unsigned sec_rsp_chips,
    input int unsigned underrun_inc,
    output bit next_rst_n,
    output bit next_req_valid,
    output bit next_req_write,
    output int unsigned next_req_addr,
    output int unsigned next_req_wdata,
    output int unsigned next_req_wstrb,
    output bit next_start_valid,
    output int unsigned next_start_channel,
    output int unsigned next_start_gen,
    output int unsigned next_start_mode,
    output int unsigned next_start_tick,
    output bit next_acq_valid,
    output int unsigned next_acq_entry,
    output int unsigned next_acq_chip,
    output bit next_sec_valid,
    output int unsigned next_sec_entry,
    output int unsigned next_sec_chip,
    output bit cfg_changed
  );
  import "DPI-C" function void cm_cfg(
    input  int unsigned channel,
    output int unsigned mode,
    output int unsigned code_b1i,
    output int unsigned code_pilot,
    output int unsigned code_data,
    output int unsigned code_sec
  );
  import "DPI-C" function int unsigned cm_errors();
  import "DPI-C" function int unsigned cm_finish();

  // Flag bits of a slot record in the bench's words
  localparam int unsigned FLAG_LOAD = 0;
  localparam int unsigned FLAG_PUSH = 1;
  localparam int unsigned FLAG_LAST = 2;
  localparam int unsigned FLAG_HALF = 3;
  localparam int unsigned FLAG_BOC_E = 4;
  localparam int unsigned FLAG_BOC_P = 5;
  localparam int unsigned FLAG_BOC_L = 6;
  localparam int unsigned FLAG_BOC6_P = 7;
  localparam int unsigned FLAG_PRBS = 8;

  logic clk_core;
  logic rst_core_n;

  lnt_slot_if slot_in ();
  lnt_slot_if slot_out ();
  lnt_cfg_if cfg ();
  lnt_reg_if reg_bus ();
  lnt_start_if start ();
  lnt_chip_req_if acq_port ();
  lnt_chip_req_if sec_port ();
  lnt_event_if events ();
  logic host_waiting;

  lnt_code_mem dut (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .slot_in   (slot_in),
      .slot_out  (slot_out),
      .cfg       (cfg),
      .reg_bus   (reg_bus),
      .host_waiting(host_waiting),
      .start     (start),
      .acq_port  (acq_port),
      .sec_port  (sec_port),
      .events    (events)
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

  // Units that only listen here
  assign start.dump_ack = 1'b0;
  assign start.loop_ack = 1'b0;
  assign cfg.ctrl = '{dma_en: 1'b0, acq_en: 1'b1, track_en: 1'b1};

  // Start
  longint unsigned seed;
  int watchdog_limit;
  bit started;

  initial begin
    started = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    watchdog_limit = cm_start(seed, $test$plusargs("verbose"));
    started = 1'b1;
  end

  initial begin
    clk_core = 1'b0;
    forever #(CORE_HALF_PS) clk_core = ~clk_core;
  end

  initial begin
    rst_core_n = 1'b0;
    reg_bus.req_valid = 1'b0;
    reg_bus.req_write = 1'b0;
    reg_bus.req_addr = '0;
    reg_bus.req_wdata = '0;
    reg_bus.req_wstrb = '0;
    start.req_valid = 1'b0;
    start.req_channel = '0;
    start.req_gen = '0;
    start.req_mode = MODE_OFF;
    start.req_tick = '0;
    acq_port.req_valid = 1'b0;
    acq_port.req_entry = '0;
    acq_port.req_chip = '0;
    sec_port.req_valid = 1'b0;
    sec_port.req_entry = '0;
    sec_port.req_chip = '0;
    slot_in.valid = '0;
    slot_in.slot = '0;
    cfg.chan = '0;
  end

  // Errors found by the bench end the run with a failure
  int unsigned errors_seen = 0;

  function automatic void check_bench_errors();
    int unsigned errors_now;
    errors_now = cm_errors();
    if (errors_now != errors_seen) begin
      errors_seen = errors_now;
      $error("lnt_code_mem_tb: %0d mismatch(es) so far, see the messages above", errors_now);
    end
  endfunction

  // Slot records to and from the bench. The bench works in whole words, and
  // only the low bits of each reach a field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void report_slot_out(int unsigned engine);
    slot_t record;
    int unsigned flags;
    record = slot_out.slot[engine];
    flags = 0;
    flags[FLAG_LOAD] = record.load;
    flags[FLAG_PUSH] = record.push;
    flags[FLAG_LAST] = record.push_last;
    flags[FLAG_HALF] = record.push_half;
    flags[FLAG_BOC_E] = record.boc_e;
    flags[FLAG_BOC_P] = record.boc_p;
    flags[FLAG_BOC_L] = record.boc_l;
    flags[FLAG_BOC6_P] = record.boc6_p;
    flags[FLAG_PRBS] = record.prbs;
    cm_slot_out(engine, slot_out.valid[engine] === 1'b1, 32'(record.channel), 32'(record.slot),
                32'(record.gen), 32'(record.mode), record.active === 1'b1, flags,
                32'(record.push_epoch), 32'($unsigned(record.i)), 32'($unsigned(record.q)), 32'({
                record.b1c_carrier, 3'b000, record.b1i_carrier}), 32'(record.b1i_chip_e),
                32'(record.b1i_chip_p), 32'(record.b1i_chip_l), 32'(record.b1c_chip_e),
                32'(record.b1c_chip_p), 32'(record.b1c_chip_l), 32'(record.chips));
  endfunction

  function automatic slot_t next_slot_in(int unsigned engine, output bit valid);
    slot_t record;
    bit active;
    int unsigned channel;
    int unsigned gen;
    int unsigned mode;
    int unsigned flags;
    int unsigned push_epoch;
    int unsigned sample_i;
    int unsigned sample_q;
    int unsigned carriers;
    int unsigned b1i_e;
    int unsigned b1i_p;
    int unsigned b1i_l;
    int unsigned b1c_e;
    int unsigned b1c_p;
    int unsigned b1c_l;
    int unsigned chips;
    cm_slot_in(engine, valid, channel, gen, mode, active, flags, push_epoch, sample_i, sample_q,
               carriers, b1i_e, b1i_p, b1i_l, b1c_e, b1c_p, b1c_l, chips);
    record = '0;
    record.channel = CHAN_W'(channel);
    record.slot = SLOT_W'(channel);
    record.gen = GEN_W'(gen);
    record.mode = mode_e'(mode);
    record.active = active;
    record.load = flags[FLAG_LOAD];
    record.push = flags[FLAG_PUSH];
    record.push_last = flags[FLAG_LAST];
    record.push_half = flags[FLAG_HALF];
    record.push_epoch = EPOCH_W'(push_epoch);
    record.i = signed'(SAMPLE_W'(sample_i));
    record.q = signed'(SAMPLE_W'(sample_q));
    record.b1i_carrier = CARRIER_IDX_W'(carriers);
    record.b1c_carrier = CARRIER_IDX_W'(carriers >> 8);
    record.b1i_chip_e = B1I_CHIP_W'(b1i_e);
    record.b1i_chip_p = B1I_CHIP_W'(b1i_p);
    record.b1i_chip_l = B1I_CHIP_W'(b1i_l);
    record.b1c_chip_e = B1C_CHIP_W'(b1c_e);
    record.b1c_chip_p = B1C_CHIP_W'(b1c_p);
    record.b1c_chip_l = B1C_CHIP_W'(b1c_l);
    record.boc_e = flags[FLAG_BOC_E];
    record.boc_p = flags[FLAG_BOC_P];
    record.boc_l = flags[FLAG_BOC_L];
    record.boc6_p = flags[FLAG_BOC6_P];
    record.prbs = flags[FLAG_PRBS];
    record.chips = chips_t'(chips);
    return record;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One call into the bench per core edge
  /* verilator lint_off UNUSEDSIGNAL */
  bit next_rst_n;
  bit next_req_valid;
  bit next_req_write;
  int unsigned next_req_addr;
  int unsigned next_req_wdata;
  int unsigned next_req_wstrb;
  bit next_start_valid;
  int unsigned next_start_channel;
  int unsigned next_start_gen;
  int unsigned next_start_mode;
  int unsigned next_start_tick;
  bit next_acq_valid;
  int unsigned next_acq_entry;
  int unsigned next_acq_chip;
  bit next_sec_valid;
  int unsigned next_sec_entry;
  int unsigned next_sec_chip;
  bit cfg_changed;
  /* verilator lint_on UNUSEDSIGNAL */
  int core_cycles;

  initial core_cycles = 0;

  /* verilator lint_off UNUSEDSIGNAL */
  always @(posedge clk_core) begin : core_edge
    int finished;
    bit valid;
    slot_t record;
    chan_cfg_t chan;
    int unsigned mode;
    int unsigned code_b1i;
    int unsigned code_pilot;
    int unsigned code_data;
    int unsigned code_sec;
    if (started) begin
      core_cycles <= core_cycles + 1;
      if (core_cycles > watchdog_limit) begin
        $fatal(1, "lnt_code_mem_tb: watchdog after %0d core cycles", core_cycles);
      end

      for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
        report_slot_out(e);
      end

      finished = cm_cycle(
        rst_core_n === 1'b1,
        reg_bus.req_ready === 1'b1,
        reg_bus.rsp_valid === 1'b1,
        reg_bus.rsp_error === 1'b1,
        reg_bus.rsp_rdata,
        start.code_ack === 1'b1,
        32'(start.b1i_ok),
        32'(start.pilot_ok),
        32'(start.data_ok),
        32'(start.sec_ok),
        acq_port.req_ready === 1'b1,
        acq_port.rsp_valid === 1'b1,
        acq_port.rsp_chips,
        sec_port.req_ready === 1'b1,
        sec_port.rsp_valid === 1'b1,
        sec_port.rsp_chips,
        32'(events.chip_underrun),
        next_rst_n,
        next_req_valid,
        next_req_write,
        next_req_addr,
        next_req_wdata,
        next_req_wstrb,
        next_start_valid,
        next_start_channel,
        next_start_gen,
        next_start_mode,
        next_start_tick,
        next_acq_valid,
        next_acq_entry,
        next_acq_chip,
        next_sec_valid,
        next_sec_entry,
        next_sec_chip,
        cfg_changed
      );

      rst_core_n <= next_rst_n;
      reg_bus.req_valid <= next_req_valid;
      reg_bus.req_write <= next_req_write;
      reg_bus.req_addr <= REG_ADDR_W'(next_req_addr);
      reg_bus.req_wdata <= next_req_wdata;
      reg_bus.req_wstrb <= REG_STRB_W'(next_req_wstrb);
      start.req_valid <= next_start_valid;
      start.req_channel <= CHAN_W'(next_start_channel);
      start.req_gen <= GEN_W'(next_start_gen);
      start.req_mode <= mode_e'(next_start_mode);
      start.req_tick <= TICK_W'(next_start_tick);
      acq_port.req_valid <= next_acq_valid;
      acq_port.req_entry <= CODE_ENTRY_W'(next_acq_entry);
      acq_port.req_chip <= 17'(next_acq_chip);
      sec_port.req_valid <= next_sec_valid;
      sec_port.req_entry <= CODE_ENTRY_W'(next_sec_entry);
      sec_port.req_chip <= 17'(next_sec_chip);

      for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
        record = next_slot_in(e, valid);
        slot_in.valid[e] <= valid;
        slot_in.slot[e]  <= record;
      end

      if (cfg_changed) begin
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          cm_cfg(c, mode, code_b1i, code_pilot, code_data, code_sec);
          chan = '0;
          chan.mode = mode_e'(mode);
          chan.epochs = EPOCHS_W'(1);
          chan.code_b1i = CODE_ENTRY_W'(code_b1i);
          chan.code_pilot = CODE_ENTRY_W'(code_pilot);
          chan.code_data = CODE_ENTRY_W'(code_data);
          chan.code_sec = SEC_ENTRY_W'(code_sec);
          cfg.chan[c] <= chan;
        end
      end

      check_bench_errors();
      if (finished != 0) begin
        if (cm_finish() != 0 && errors_seen == 0) begin
          $error("lnt_code_mem_tb: code_mem_unit failed");
        end
        $finish;
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

// Unit testbench of the loop path: lnt_disc, lnt_chan_seq and lnt_loop around the C++ bench
module lnt_loop_tb #(
    // 0 the loop checks, 1 pull-in trials at 40 dB-Hz, 2 range jitter and
    // subcarrier chip (target 3), 3 pull-in to coherent lock (target 4),
    // 4 loop bandwidths at the ends of their ranges
    parameter int unsigned SCENARIO = 0
);
  timeunit 1ps; timeprecision 1ps;

  import lnt_pkg::*;

  localparam int unsigned CORE_HALF_PS = 1250;

  // Record fields exchanged with the bench, one 64-bit word each
  localparam int unsigned F_CHANNEL = 0;
  localparam int unsigned F_GEN = 1;
  localparam int unsigned F_EPOCH = 2;
  localparam int unsigned F_EPOCHS = 3;
  localparam int unsigned F_MODE = 4;
  localparam int unsigned F_FLAGS = 5;
  localparam int unsigned F_WIPE = 6;
  localparam int unsigned F_B1C_FREQ = 7;
  localparam int unsigned F_B1I_FREQ = 8;
  localparam int unsigned F_CODE_FREQ = 9;
  localparam int unsigned F_SLEW_RATE = 10;
  localparam int unsigned F_SLEW_COUNT = 11;
  localparam int unsigned F_STEPS = 12;
  localparam int unsigned F_NEXT_B1C = 13;
  localparam int unsigned F_NEXT_B1I = 14;
  localparam int unsigned F_NEXT_EPOCHS = 15;
  localparam int unsigned F_SUM_I = 16;
  localparam int unsigned F_SUM_Q = 25;
  localparam int unsigned F_FLL_CROSS = 34;
  localparam int unsigned F_FLL_DOT = 35;
  localparam int unsigned F_PREF_PILOT = 16;
  localparam int unsigned F_FOUR_QUADRANT = 17;
  localparam int unsigned F_E_PLL = 18;
  localparam int unsigned F_E_FLL = 19;
  localparam int unsigned F_DLL = 20;
  localparam int unsigned F_E_SC_COHERENT = 21;
  localparam int unsigned F_E_SC_NONCOHERENT = 22;
  localparam int unsigned F_CN0 = 23;
  localparam int unsigned F_PLL_METRIC = 24;
  localparam int unsigned F_SC_METRIC = 25;
  localparam int unsigned F_PROMPT_I_RE = 26;
  localparam int unsigned F_PROMPT_I_IM = 27;
  localparam int unsigned F_PROMPT_C_RE = 28;
  localparam int unsigned F_PROMPT_C_IM = 29;
  localparam int unsigned F_STATE = 16;
  localparam int unsigned F_COMMIT = 17;
  localparam int unsigned F_SC_CLOSED = 18;
  localparam int unsigned F_STEP_B1C = 19;
  localparam int unsigned F_REQ_E_PLL = 20;
  localparam int unsigned F_REQ_E_FLL = 21;
  localparam int unsigned F_REQ_DLL = 22;
  localparam int unsigned F_REQ_E_SC = 23;
  localparam int unsigned F_DELAY_RESID = 36;
  localparam int unsigned F_E_FLL_LONG = 37;
  localparam int unsigned F_FREQ_PULL = 38;

  // Bench in C++
  import "DPI-C" function int lt_start(
    input longint unsigned seed,
    input bit verbose,
    input int unsigned scenario
  );
  import "DPI-C" function int lt_cycle(
    input bit rst_n,
    input bit intg_ready,
    input bit loop_ack,
    input int unsigned stop,
    input int unsigned single_epoch,
    input int unsigned pilot_confirmed,
    input int unsigned stale_drop_loop,
    input bit chan_event,
    input bit req_ready,
    input bit rsp_valid,
    input bit rsp_error,
    input int unsigned rsp_rdata,
    output bit next_rst_n,
    output bit next_intg_valid,
    output bit next_shadow_ready,
    output bit next_start_valid,
    output int unsigned next_start_channel,
    output int unsigned next_start_gen,
    output int unsigned next_start_mode,
    output int unsigned next_start_tick,
    output int unsigned next_start_b1c,
    output int unsigned next_start_b1i,
    output bit next_req_valid,
    output bit next_req_write,
    output int unsigned next_req_addr,
    output int unsigned next_req_wdata,
    output int unsigned next_req_wstrb,
    output bit channels_changed
  );
  import "DPI-C" function longint lt_intg_field(input int unsigned field);
  import "DPI-C" function void lt_channel(
    input  int unsigned channel,
    output int unsigned run,
    output bit          start_late,
    output int unsigned gen,
    output int unsigned phases,
    output int unsigned mode,
    output int unsigned epochs,
    output int unsigned spacing,
    output int unsigned profiles
  );
  import "DPI-C" function int unsigned lt_globals(output int unsigned nh_code);
  import "DPI-C" function void lt_record_field(
    input int unsigned  field,
    input longint value
  );
  import "DPI-C" function void lt_disc_done();
  import "DPI-C" function void lt_loop_req_done();
  import "DPI-C" function void lt_shadow(
    input int unsigned channel,
    input int unsigned gen,
    input int unsigned field,
    input int unsigned data
  );
  import "DPI-C" function void lt_phase_write(
    input int unsigned channel,
    input bit nh,
    input bit phase_valid,
    input int unsigned offset
  );
  import "DPI-C" function int unsigned lt_errors();
  import "DPI-C" function int unsigned lt_finish();

  logic clk_core;
  logic rst_core_n;

  lnt_intg_if integrations ();
  lnt_disc_if discriminators ();
  lnt_loop_req_if loop_req ();
  lnt_shadow_if shadow ();
  lnt_start_if start ();
  lnt_seqctl_if seqctl ();
  lnt_chanctl_if chanctl ();
  lnt_chstat_if chstat ();
  lnt_phase_wr_if phase_wr ();
  lnt_phase_if phase ();
  lnt_cfg_if cfg ();
  lnt_event_if events ();
  lnt_reg_if disc_bus ();
  lnt_reg_if loop_bus ();
  lnt_reg_if seq_bus ();
  lnt_search_if search ();
  lnt_handoff_if handoff ();

  lnt_disc u_disc (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .intg      (integrations),
      .disc      (discriminators),
      .seqctl    (seqctl),
      .reg_bus   (disc_bus)
  );

  lnt_chan_seq u_chan_seq (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .disc      (discriminators),
      .loop_req  (loop_req),
      .seqctl    (seqctl),
      .chanctl   (chanctl),
      .chstat    (chstat),
      .phase_wr  (phase_wr),
      .phase     (phase),
      .cfg       (cfg),
      .reg_bus   (seq_bus),
      .events    (events),
      .search     (search),
      .handoff    (handoff),
      .loop_params(shadow),
      .start      (start)
  );

  lnt_loop u_loop (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .req       (loop_req),
      .shadow    (shadow),
      .start     (start),
      .chanctl   (chanctl),
      .cfg       (cfg),
      .reg_bus   (loop_bus),
      .events    (events)
  );

  lnt_reg_if_chk u_disc_bus_chk (
      .clk      (clk_core),
      .rst_n    (rst_core_n),
      .req_valid(disc_bus.req_valid),
      .req_ready(disc_bus.req_ready),
      .req_write(disc_bus.req_write),
      .req_addr (disc_bus.req_addr),
      .req_wdata(disc_bus.req_wdata),
      .req_wstrb(disc_bus.req_wstrb),
      .rsp_valid(disc_bus.rsp_valid),
      .rsp_rdata(disc_bus.rsp_rdata),
      .rsp_error(disc_bus.rsp_error)
  );

  lnt_reg_if_chk u_loop_bus_chk (
      .clk      (clk_core),
      .rst_n    (rst_core_n),
      .req_valid(loop_bus.req_valid),
      .req_ready(loop_bus.req_ready),
      .req_write(loop_bus.req_write),
      .req_addr (loop_bus.req_addr),
      .req_wdata(loop_bus.req_wdata),
      .req_wstrb(loop_bus.req_wstrb),
      .rsp_valid(loop_bus.rsp_valid),
      .rsp_rdata(loop_bus.rsp_rdata),
      .rsp_error(loop_bus.rsp_error)
  );

  lnt_reg_if_chk u_seq_bus_chk (
      .clk      (clk_core),
      .rst_n    (rst_core_n),
      .req_valid(seq_bus.req_valid),
      .req_ready(seq_bus.req_ready),
      .req_write(seq_bus.req_write),
      .req_addr (seq_bus.req_addr),
      .req_wdata(seq_bus.req_wdata),
      .req_wstrb(seq_bus.req_wstrb),
      .rsp_valid(seq_bus.rsp_valid),
      .rsp_rdata(seq_bus.rsp_rdata),
      .rsp_error(seq_bus.rsp_error)
  );

  // Units that are not in this bench
  assign start.dump_ack = 1'b0;
  assign start.code_ack = 1'b0;
  assign start.b1i_ok = '1;
  assign start.pilot_ok = '1;
  assign start.data_ok = '1;
  assign start.sec_ok = '1;
  assign cfg.gap = 1'b0;

  // No acquisition engine and no NCO start port: requests stay pending
  assign search.take = '0;
  assign search.res_valid = 1'b0;
  assign search.res = '0;
  assign search.step_ok = 1'b1;
  assign handoff.ready = 1'b0;
  assign handoff.refused = 1'b0;
  assign handoff.index = '0;

  // Start
  longint unsigned seed;
  int watchdog_limit;
  bit started;

  initial begin
    started = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    watchdog_limit = lt_start(seed, $test$plusargs("verbose"), SCENARIO);
    started = 1'b1;
  end

  initial begin
    clk_core = 1'b0;
    forever #(CORE_HALF_PS) clk_core = ~clk_core;
  end

  initial begin
    rst_core_n = 1'b0;
    integrations.valid = 1'b0;
    integrations.intg = '0;
    shadow.ready = 1'b0;
    start.req_valid = 1'b0;
    start.req_channel = '0;
    start.req_gen = '0;
    start.req_mode = MODE_OFF;
    start.req_tick = '0;
    start.req_b1c_freq = '0;
    start.req_b1i_freq = '0;
    chanctl.run = '0;
    chanctl.start_late = '0;
    chanctl.gen = '0;
    chanctl.host_stop = '0;
    phase.nh_valid = '0;
    phase.nh_offset = '0;
    phase.sec_valid = '0;
    phase.sec_offset = '0;
    phase.nh_code = '0;
    cfg.ctrl = '0;
    cfg.chan = '0;
    disc_bus.req_valid = 1'b0;
    disc_bus.req_write = 1'b0;
    disc_bus.req_addr = '0;
    disc_bus.req_wdata = '0;
    disc_bus.req_wstrb = '0;
    loop_bus.req_valid = 1'b0;
    loop_bus.req_write = 1'b0;
    loop_bus.req_addr = '0;
    loop_bus.req_wdata = '0;
    loop_bus.req_wstrb = '0;
    seq_bus.req_valid = 1'b0;
    seq_bus.req_write = 1'b0;
    seq_bus.req_addr = '0;
    seq_bus.req_wdata = '0;
    seq_bus.req_wstrb = '0;
  end

  // Errors found by the bench end the run with a failure
  int unsigned errors_seen = 0;

  function automatic void check_bench_errors();
    int unsigned errors_now;
    errors_now = lt_errors();
    if (errors_now != errors_seen) begin
      errors_seen = errors_now;
      $error("lnt_loop_tb: %0d mismatch(es) so far, see the messages above", errors_now);
    end
  endfunction

  // Records to and from the bench. The bench works in whole words, and only
  // the low bits of each reach a field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic force_t read_force();
    force_t f;
    logic [1:0] steps;
    steps = 2'(lt_intg_field(F_STEPS));
    f.b1c_freq = FREQ_W'(lt_intg_field(F_B1C_FREQ));
    f.b1i_freq = FREQ_W'(lt_intg_field(F_B1I_FREQ));
    f.code_freq = FREQ_W'(lt_intg_field(F_CODE_FREQ));
    f.slew_rate = FREQ_W'(lt_intg_field(F_SLEW_RATE));
    f.slew_count = SLEW_COUNT_W'(lt_intg_field(F_SLEW_COUNT));
    f.step_b1c = steps[0];
    f.step_b1i = steps[1];
    f.next_b1c_freq = FREQ_W'(lt_intg_field(F_NEXT_B1C));
    f.next_b1i_freq = FREQ_W'(lt_intg_field(F_NEXT_B1I));
    f.next_epochs = EPOCHS_W'(lt_intg_field(F_NEXT_EPOCHS));
    f.delay_resid = 32'(lt_intg_field(F_DELAY_RESID));
    return f;
  endfunction

  function automatic wipe_t unpack_wipe(longint unsigned word);
    wipe_t w;
    w.nh_valid = word[16];
    w.nh_offset = word[15:11];
    w.sec_valid = word[17];
    w.sec_offset = word[10:0];
    return w;
  endfunction

  function automatic longint unsigned pack_wipe(wipe_t w);
    longint unsigned word;
    word = '0;
    word[16] = w.nh_valid;
    word[15:11] = w.nh_offset;
    word[17] = w.sec_valid;
    word[10:0] = w.sec_offset;
    return word;
  endfunction

  function automatic intg_t read_intg();
    intg_t r;
    logic [2:0] flags;
    flags = 3'(lt_intg_field(F_FLAGS));
    r.channel = CHAN_W'(lt_intg_field(F_CHANNEL));
    r.gen = GEN_W'(lt_intg_field(F_GEN));
    r.epoch = EPOCH_W'(lt_intg_field(F_EPOCH));
    r.epochs = EPOCHS_W'(lt_intg_field(F_EPOCHS));
    r.mode = mode_e'(3'(lt_intg_field(F_MODE)));
    r.first = flags[0];
    r.underrun = flags[1];
    r.lost = flags[2];
    r.wipe = unpack_wipe(lt_intg_field(F_WIPE));
    r.in_force = read_force();
    for (int unsigned k = 0; k < NUM_CORRELATORS; k++) begin
      r.sum_i[k] = INTG_W'(lt_intg_field(F_SUM_I + k));
      r.sum_q[k] = INTG_W'(lt_intg_field(F_SUM_Q + k));
    end
    r.fll_cross = lt_intg_field(F_FLL_CROSS);
    r.fll_dot = lt_intg_field(F_FLL_DOT);
    return r;
  endfunction

  function automatic void report_force(force_t f);
    lt_record_field(F_B1C_FREQ, longint'(f.b1c_freq));
    lt_record_field(F_B1I_FREQ, longint'(f.b1i_freq));
    lt_record_field(F_CODE_FREQ, longint'(f.code_freq));
    lt_record_field(F_SLEW_RATE, longint'(f.slew_rate));
    lt_record_field(F_SLEW_COUNT, longint'(f.slew_count));
    lt_record_field(F_STEPS, longint'({f.step_b1i, f.step_b1c}));
    lt_record_field(F_NEXT_B1C, longint'(f.next_b1c_freq));
    lt_record_field(F_NEXT_B1I, longint'(f.next_b1i_freq));
    lt_record_field(F_NEXT_EPOCHS, longint'(f.next_epochs));
    lt_record_field(F_DELAY_RESID, longint'(f.delay_resid));
  endfunction

  function automatic void report_disc(disc_t d);
    lt_record_field(F_CHANNEL, longint'(d.channel));
    lt_record_field(F_GEN, longint'(d.gen));
    lt_record_field(F_EPOCH, longint'(d.epoch));
    lt_record_field(F_EPOCHS, longint'(d.epochs));
    lt_record_field(F_MODE, longint'(d.mode));
    lt_record_field(F_FLAGS, longint'({d.lost, d.underrun, d.first}));
    lt_record_field(F_WIPE, longint'(pack_wipe(d.wipe)));
    report_force(d.in_force);
    lt_record_field(F_PREF_PILOT, longint'(d.pref_pilot));
    lt_record_field(F_FOUR_QUADRANT, longint'(d.pll_four_quadrant));
    lt_record_field(F_E_PLL, longint'(d.e_pll));
    lt_record_field(F_E_FLL, longint'(d.e_fll));
    lt_record_field(F_E_FLL_LONG, longint'(d.e_fll_long));
    lt_record_field(F_DLL, longint'(d.dll));
    lt_record_field(F_E_SC_COHERENT, longint'(d.e_sc_coherent));
    lt_record_field(F_E_SC_NONCOHERENT, longint'(d.e_sc_noncoherent));
    lt_record_field(F_CN0, longint'(d.cn0));
    lt_record_field(F_PLL_METRIC, longint'(d.pll_metric));
    lt_record_field(F_SC_METRIC, longint'(d.sc_metric));
    lt_record_field(F_PROMPT_I_RE, longint'(d.prompt_i_re));
    lt_record_field(F_PROMPT_I_IM, longint'(d.prompt_i_im));
    lt_record_field(F_PROMPT_C_RE, longint'(d.prompt_c_re));
    lt_record_field(F_PROMPT_C_IM, longint'(d.prompt_c_im));
    lt_disc_done();
  endfunction

  function automatic void report_loop_req(loop_req_t r);
    lt_record_field(F_CHANNEL, longint'(r.channel));
    lt_record_field(F_GEN, longint'(r.gen));
    lt_record_field(F_EPOCH, longint'(r.epoch));
    lt_record_field(F_EPOCHS, longint'(r.epochs));
    lt_record_field(F_MODE, longint'(r.mode));
    lt_record_field(F_FLAGS, longint'(r.first));
    report_force(r.in_force);
    lt_record_field(F_STATE, longint'(r.state));
    lt_record_field(F_COMMIT, longint'(r.commit));
    lt_record_field(F_SC_CLOSED, longint'(r.sc_closed));
    lt_record_field(F_STEP_B1C, longint'(r.step_b1c));
    lt_record_field(F_REQ_E_PLL, longint'(r.e_pll));
    lt_record_field(F_REQ_E_FLL, longint'(r.e_fll));
    lt_record_field(F_REQ_DLL, longint'(r.dll));
    lt_record_field(F_REQ_E_SC, longint'(r.e_sc));
    lt_record_field(F_E_FLL_LONG, longint'(r.e_fll_long));
    lt_record_field(F_FREQ_PULL, longint'(r.freq_pull));
    lt_loop_req_done();
  endfunction

  // Channel levels, read from the bench when they change
  function automatic void load_channels();
    int unsigned run;
    bit start_late;
    int unsigned gen;
    int unsigned phases;
    int unsigned mode;
    int unsigned epochs;
    int unsigned spacing;
    int unsigned profiles;
    int unsigned ctrl;
    int unsigned nh_code;
    chan_cfg_t chan;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      lt_channel(c, run, start_late, gen, phases, mode, epochs, spacing, profiles);
      chanctl.run[c] <= 2'(run);
      chanctl.start_late[c] <= start_late;
      chanctl.gen[c] <= GEN_W'(gen);
      phase.nh_valid[c] <= phases[16];
      phase.nh_offset[c] <= phases[15:11];
      phase.sec_valid[c] <= phases[17];
      phase.sec_offset[c] <= phases[10:0];
      chan = '0;
      chan.mode = mode_e'(3'(mode));
      chan.epochs = EPOCHS_W'(epochs);
      chan.spacing_b1i = spacing[4:0];
      chan.spacing_b1c = spacing[12:8];
      chan.profile_pullin = profiles[2:0];
      chan.profile_lock = profiles[6:4];
      chan.profile_coherent = profiles[10:8];
      chan.profile_freq = profiles[14:12];
      cfg.chan[c] <= chan;
    end
    ctrl = lt_globals(nh_code);
    cfg.ctrl <= global_ctrl_t'(3'(ctrl));
    phase.nh_code <= MAX_EPOCHS'(nh_code);
  endfunction

  // Register bus of the window the address falls in
  function automatic logic [1:0] window_of(logic [REG_ADDR_W-1:0] address);
    case (address[REG_ADDR_W-1:WINDOW_W])
      8'h05:   return 2'd0;
      8'h06:   return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  logic [1:0] bus_window;
  logic bus_req_ready;
  logic bus_rsp_valid;
  logic bus_rsp_error;
  reg_data_t bus_rsp_rdata;

  initial bus_window = 2'd2;

  always_comb begin
    case (bus_window)
      2'd0: begin
        bus_req_ready = disc_bus.req_ready;
        bus_rsp_valid = disc_bus.rsp_valid;
        bus_rsp_error = disc_bus.rsp_error;
        bus_rsp_rdata = disc_bus.rsp_rdata;
      end
      2'd1: begin
        bus_req_ready = loop_bus.req_ready;
        bus_rsp_valid = loop_bus.rsp_valid;
        bus_rsp_error = loop_bus.rsp_error;
        bus_rsp_rdata = loop_bus.rsp_rdata;
      end
      default: begin
        bus_req_ready = seq_bus.req_ready;
        bus_rsp_valid = seq_bus.rsp_valid;
        bus_rsp_error = seq_bus.rsp_error;
        bus_rsp_rdata = seq_bus.rsp_rdata;
      end
    endcase
  end

  // One call into the bench per core edge
  /* verilator lint_off UNUSEDSIGNAL */
  bit next_rst_n;
  bit next_intg_valid;
  bit next_shadow_ready;
  bit next_start_valid;
  int unsigned next_start_channel;
  int unsigned next_start_gen;
  int unsigned next_start_mode;
  int unsigned next_start_tick;
  int unsigned next_start_b1c;
  int unsigned next_start_b1i;
  bit next_req_valid;
  bit next_req_write;
  int unsigned next_req_addr;
  int unsigned next_req_wdata;
  int unsigned next_req_wstrb;
  bit channels_changed;
  /* verilator lint_on UNUSEDSIGNAL */
  int core_cycles;

  initial core_cycles = 0;

  always @(posedge clk_core) begin : core_edge
    int finished;
    logic [1:0] window;
    if (started) begin
      core_cycles <= core_cycles + 1;
      if (core_cycles > watchdog_limit) begin
        $fatal(1, "lnt_loop_tb: watchdog after %0d core cycles", core_cycles);
      end

      // Handshakes of the cycle that ends here
      if (rst_core_n === 1'b1) begin
        if (discriminators.valid === 1'b1 && discriminators.ready === 1'b1) begin
          report_disc(discriminators.disc);
        end
        if (loop_req.valid === 1'b1 && loop_req.ready === 1'b1) begin
          report_loop_req(loop_req.req);
        end
        if (shadow.valid === 1'b1 && shadow.ready === 1'b1) begin
          lt_shadow(32'(shadow.write.channel), 32'(shadow.write.gen), 32'(shadow.write.field),
                    shadow.write.data);
        end
        if (phase_wr.valid === 1'b1) begin
          lt_phase_write(32'(phase_wr.channel), phase_wr.nh, phase_wr.phase_valid,
                         32'(phase_wr.offset));
        end
      end

      finished = lt_cycle(
        rst_core_n === 1'b1,
        integrations.ready === 1'b1,
        start.loop_ack === 1'b1,
        32'(chanctl.stop),
        32'(seqctl.single_epoch),
        32'(seqctl.pilot_confirmed),
        32'(events.stale_drop_loop),
        events.chan_event === 1'b1,
        bus_req_ready === 1'b1,
        bus_rsp_valid === 1'b1,
        bus_rsp_error === 1'b1,
        bus_rsp_rdata,
        next_rst_n,
        next_intg_valid,
        next_shadow_ready,
        next_start_valid,
        next_start_channel,
        next_start_gen,
        next_start_mode,
        next_start_tick,
        next_start_b1c,
        next_start_b1i,
        next_req_valid,
        next_req_write,
        next_req_addr,
        next_req_wdata,
        next_req_wstrb,
        channels_changed
      );

      rst_core_n <= next_rst_n;
      integrations.valid <= next_intg_valid;
      if (next_intg_valid) begin
        integrations.intg <= read_intg();
      end
      shadow.ready <= next_shadow_ready;
      start.req_valid <= next_start_valid;
      start.req_channel <= CHAN_W'(next_start_channel);
      start.req_gen <= GEN_W'(next_start_gen);
      start.req_mode <= mode_e'(3'(next_start_mode));
      start.req_tick <= TICK_W'(next_start_tick);
      start.req_b1c_freq <= next_start_b1c;
      start.req_b1i_freq <= next_start_b1i;

      // The request goes to the window of its address and the others stay idle
      window = window_of(REG_ADDR_W'(next_req_addr));
      if (next_req_valid) begin
        bus_window <= window;
      end
      disc_bus.req_valid <= next_req_valid && (window == 2'd0);
      loop_bus.req_valid <= next_req_valid && (window == 2'd1);
      seq_bus.req_valid <= next_req_valid && (window == 2'd2);
      disc_bus.req_write <= next_req_write;
      loop_bus.req_write <= next_req_write;
      seq_bus.req_write <= next_req_write;
      disc_bus.req_addr <= REG_ADDR_W'(next_req_addr);
      loop_bus.req_addr <= REG_ADDR_W'(next_req_addr);
      seq_bus.req_addr <= REG_ADDR_W'(next_req_addr);
      disc_bus.req_wdata <= next_req_wdata;
      loop_bus.req_wdata <= next_req_wdata;
      seq_bus.req_wdata <= next_req_wdata;
      disc_bus.req_wstrb <= REG_STRB_W'(next_req_wstrb);
      loop_bus.req_wstrb <= REG_STRB_W'(next_req_wstrb);
      seq_bus.req_wstrb <= REG_STRB_W'(next_req_wstrb);

      if (channels_changed) begin
        load_channels();
      end

      // The target runs measure every figure first and fail at the end
      if (SCENARIO < 2) begin
        check_bench_errors();
      end
      if (finished != 0) begin
        if (lt_finish() != 0 && errors_seen == 0) begin
          $error("lnt_loop_tb: scenario %0d failed", SCENARIO);
        end
        $finish;
      end
    end
  end

endmodule

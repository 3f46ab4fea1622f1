// Unit testbench of the handoff: lnt_chan_seq_handoff against the C++ bench, and
// the start checks of lnt_nco_go for handoffs and host GOs side by side
module lnt_handoff_tb;
  timeunit 1ps; timeprecision 1ps;

  import lnt_pkg::*;
  import lnt_nco_pkg::*;

  localparam int unsigned CORE_HALF_PS = 1250;

  import "DPI-C" function longint ho_start(input longint unsigned seed);
  import "DPI-C" function int ho_cycle(
    input bit start_ready,
    input bit done_valid,
    input int unsigned channel,
    input longint unsigned start,
    input int unsigned tick,
    input int unsigned frac,
    input int unsigned epoch,
    input int unsigned b1c_freq,
    input int unsigned b1i_freq,
    input int unsigned code_freq,
    output bit rst_n,
    output bit start_valid,
    output int unsigned req_channel,
    output int unsigned req_mode,
    output int unsigned req_code_phase,
    output int unsigned req_doppler,
    output longint unsigned req_first_index,
    output longint unsigned req_index,
    output int unsigned req_f_sc,
    output int unsigned req_f_tick,
    output bit done_ready
  );
  import "DPI-C" function int unsigned ho_errors();
  import "DPI-C" function int ho_finish(
    input int unsigned start_errors,
    input int unsigned start_checks
  );

  logic clk;
  logic rst_n;
  logic start_valid;
  logic start_ready;
  acq_res_t result;
  mode_e mode;
  logic [FREQ_W-1:0] f_sc;
  logic [FREQ_W-1:0] f_tick;
  logic [INDEX_W-1:0] index;
  logic done_valid;
  logic done_ready;
  handoff_t start;

  lnt_chan_seq_handoff dut (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .result(result),
      .mode(mode),
      .f_sc(f_sc),
      .f_tick(f_tick),
      .index(index),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .start(start)
  );

  // Results of the start checks further down
  int unsigned start_errors;
  int unsigned start_checks;
  bit starts_done;

  longint unsigned seed;
  longint watchdog_limit;
  bit started;
  int unsigned errors_seen;
  longint core_cycles;

  initial begin
    started = 1'b0;
    errors_seen = 0;
    core_cycles = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    watchdog_limit = ho_start(seed);
    started = 1'b1;
  end

  initial begin
    clk = 1'b0;
    forever #(CORE_HALF_PS) clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    start_valid = 1'b0;
    result = '0;
    mode = MODE_OFF;
    f_sc = '0;
    f_tick = '0;
    index = '0;
    done_ready = 1'b0;
  end

  // One call into the bench per edge. The bench works in whole words, and
  // only the low bits of each reach a port.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin : edge_call
    int finished;
    int unsigned errors_now;
    bit next_rst_n;
    bit next_start_valid;
    int unsigned next_channel;
    int unsigned next_mode;
    int unsigned next_code_phase;
    int unsigned next_doppler;
    longint unsigned next_first_index;
    longint unsigned next_index;
    int unsigned next_f_sc;
    int unsigned next_f_tick;
    bit next_done_ready;
    if (started) begin
      core_cycles <= core_cycles + 1;
      if (core_cycles > watchdog_limit) begin
        $fatal(1, "lnt_handoff_tb: watchdog after %0d cycles", core_cycles);
      end
      finished = ho_cycle(
        start_ready === 1'b1,
        done_valid === 1'b1,
        32'(start.channel),
        64'(start.start),
        32'(start.tick),
        start.frac,
        32'(start.epoch),
        start.b1c_freq,
        start.b1i_freq,
        start.code_freq,
        next_rst_n,
        next_start_valid,
        next_channel,
        next_mode,
        next_code_phase,
        next_doppler,
        next_first_index,
        next_index,
        next_f_sc,
        next_f_tick,
        next_done_ready
      );
      rst_n <= next_rst_n;
      start_valid <= next_start_valid;
      result <= '{
          channel: CHAN_W'(next_channel),
          detected: 1'b1,
          code_phase: ACQ_PHASE_W'(next_code_phase),
          doppler: next_doppler,
          index: INDEX_W'(next_first_index)
      };
      mode <= mode_e'(next_mode);
      f_sc <= next_f_sc;
      f_tick <= next_f_tick;
      index <= INDEX_W'(next_index);
      done_ready <= next_done_ready;

      errors_now = ho_errors();
      if (errors_now != errors_seen) begin
        errors_seen = errors_now;
        $error("lnt_handoff_tb: %0d mismatch(es) so far, see the messages above", errors_now);
      end
      if (finished != 0 && starts_done) begin
        if (ho_finish(
                start_errors, start_checks
            ) != 0 && errors_seen == 0 && start_errors == 0) begin
          $error("lnt_handoff_tb: handoff_unit failed");
        end
        $finish;
      end
    end
  end
  /* verilator lint_on BLKSEQ */
  /* verilator lint_on UNUSEDSIGNAL */

  // Start checks of lnt_nco_go. Only the context fields a start sets are compared.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned START_ROUNDS = 3000;
  localparam int unsigned START_TIMEOUT = 200;

  logic track_en;
  chan_cfg_t [NUM_CHANNELS-1:0] chan_cfg;
  logic [NUM_CHANNELS-1:0] b1i_ok;
  logic [NUM_CHANNELS-1:0] pilot_ok;
  logic [NUM_CHANNELS-1:0] data_ok;
  run_e [NUM_CHANNELS-1:0] run_state;
  logic host_valid;
  logic [CHAN_W-1:0] host_channel;
  staging_t host_staging;
  logic host_done;
  logic host_refused;
  logic handoff_valid;
  logic handoff_ready;
  handoff_t handoff_start;
  logic handoff_refused;
  logic go_valid;
  logic [CHAN_W-1:0] go_channel;
  mode_e go_mode;
  logic [TICK_W-1:0] go_tick;
  logic [INDEX_W-1:0] go_index;
  logic [FREQ_W-1:0] go_b1c_freq;
  logic [FREQ_W-1:0] go_b1i_freq;
  logic [NUM_ENGINES-1:0] ctx_wr_en;
  logic [SLOT_W-1:0] ctx_wr_slot;
  context_t ctx_wr_data;
  logic [NUM_ENGINES-1:0] ctx_wr_grant;

  lnt_nco_go go_dut (
      .clk(clk),
      .rst_n(rst_n),
      .track_en(track_en),
      .chan_cfg(chan_cfg),
      .b1i_ok(b1i_ok),
      .pilot_ok(pilot_ok),
      .data_ok(data_ok),
      .run_state(run_state),
      .host_valid(host_valid),
      .host_channel(host_channel),
      .host_staging(host_staging),
      .host_done(host_done),
      .host_refused(host_refused),
      .handoff_valid(handoff_valid),
      .handoff_ready(handoff_ready),
      .handoff_start(handoff_start),
      .handoff_refused(handoff_refused),
      .go_valid(go_valid),
      .go_channel(go_channel),
      .go_mode(go_mode),
      .go_tick(go_tick),
      .go_index(go_index),
      .go_b1c_freq(go_b1c_freq),
      .go_b1i_freq(go_b1i_freq),
      .ctx_wr_en(ctx_wr_en),
      .ctx_wr_slot(ctx_wr_slot),
      .ctx_wr_data(ctx_wr_data),
      .ctx_wr_grant(ctx_wr_grant)
  );

  // The write port is free in some cycles only
  always @(posedge clk) begin
    ctx_wr_grant <= ctx_wr_en & NUM_ENGINES'($urandom_range(7, 0));
  end

  function automatic void start_error(string what);
    start_errors++;
    if (start_errors <= 20) begin
      $display("ERROR lnt_nco_go: %s", what);
    end
  endfunction

  // The GO refusals of "Channel start and stop"
  function automatic bit expect_refused(logic [CHAN_W-1:0] channel, staging_t staged);
    mode_e chan_mode;
    int unsigned ticks;
    chan_mode = chan_cfg[channel].mode;
    ticks = (chan_mode == MODE_B1I_LEGACY) ? TICKS_B1I : TICKS_B1C;
    if (!track_en || chan_mode == MODE_OFF) return 1'b1;
    if (run_state[channel] inside {RUN_QUEUED, RUN_REQUEST, RUN_ARMED}) return 1'b1;
    if (32'(staged.code_tick) >= ticks || 32'(staged.epoch) >= EPOCHS_PER_FRAME) return 1'b1;
    if (chan_mode != MODE_B1I_LEGACY &&
        (32'(staged.epoch) % 10) != (32'(staged.code_tick) / TICKS_B1I))
      return 1'b1;
    if (chan_mode inside {MODE_B1I_LEGACY, MODE_B1I_BPSK_LIKE, MODE_JOINT} && !b1i_ok[channel])
      return 1'b1;
    if (chan_mode != MODE_B1I_LEGACY && !pilot_ok[channel]) return 1'b1;
    if (chan_mode == MODE_B1C_DATA_PILOT && !data_ok[channel]) return 1'b1;
    return 1'b0;
  endfunction

  // A staged context that mostly passes the tick and epoch rules
  function automatic staging_t random_staging(mode_e chan_mode);
    staging_t staged;
    int unsigned ticks;
    ticks = (chan_mode == MODE_B1I_LEGACY) ? TICKS_B1I : TICKS_B1C;
    staged.b1c_phase = $urandom();
    staged.b1c_freq = $urandom();
    staged.b1i_phase = $urandom();
    staged.b1i_freq = $urandom();
    staged.code_frac = $urandom();
    staged.code_tick = TICK_W'($urandom_range(ticks - 1, 0));
    staged.code_freq = $urandom();
    staged.epoch = EPOCH_W
        '(($urandom_range(EPOCHS_PER_FRAME / 10 - 1, 0)) * 10 + 32'(staged.code_tick) / TICKS_B1I);
    staged.start_index = {16'($urandom()), $urandom()};
    case ($urandom_range(
        13, 0
    ))
      0: staged.code_tick = TICK_W'($urandom_range(32767, ticks));
      1: staged.epoch = EPOCH_W'($urandom_range(32767, EPOCHS_PER_FRAME));
      2: staged.epoch = EPOCH_W'($urandom_range(EPOCHS_PER_FRAME - 1, 0));
      3: staged.code_tick = TICK_W'(ticks - 1);
      4: staged.code_tick = TICK_W'(ticks);
      5: begin
        staged.code_tick = TICK_W'($urandom_range(TICKS_B1I - 1, 0));
        staged.epoch = EPOCH_W'(EPOCHS_PER_FRAME);
      end
      6: staged.epoch = EPOCH_W'(EPOCHS_PER_FRAME - 10 + 32'(staged.code_tick) / TICKS_B1I);
      default: ;
    endcase
    return staged;
  endfunction

  function automatic handoff_t to_handoff(logic [CHAN_W-1:0] channel, staging_t staged);
    return
    '{
        channel: channel,
        start: staged.start_index,
        tick: staged.code_tick,
        frac: staged.code_frac,
        epoch: staged.epoch,
        b1c_freq: staged.b1c_freq,
        b1i_freq: staged.b1i_freq,
        code_freq: staged.code_freq
    }
    ;
  endfunction

  // The context written for an accepted start
  task automatic check_written(logic [CHAN_W-1:0] channel, staging_t staged, bit from_handoff);
    logic [NUM_ENGINES-1:0] lane_bit;
    lane_bit = NUM_ENGINES'(1'b1) << (32'(channel) / NUM_SLOTS);
    start_checks++;
    if (!go_valid || go_channel != channel || go_mode != chan_cfg[channel].mode ||
        go_tick != staged.code_tick || go_index != staged.start_index ||
        go_b1c_freq != staged.b1c_freq || go_b1i_freq != staged.b1i_freq) begin
      start_error($sformatf("channel %0d: start not passed on as staged", channel));
    end
    if (ctx_wr_en != lane_bit || (ctx_wr_grant & lane_bit) == '0 ||
        32'(ctx_wr_slot) != 32'(channel) % NUM_SLOTS) begin
      start_error($sformatf("channel %0d: context written to the wrong slot", channel));
    end
    if (ctx_wr_data.b1c.phase != (from_handoff ? '0 : staged.b1c_phase) ||
        ctx_wr_data.b1i.phase != (from_handoff ? '0 : staged.b1i_phase) ||
        ctx_wr_data.b1c.cycles != '0 || ctx_wr_data.b1i.cycles != '0 ||
        ctx_wr_data.b1c.freq != staged.b1c_freq || ctx_wr_data.b1i.freq != staged.b1i_freq ||
        ctx_wr_data.tick != staged.code_tick || ctx_wr_data.frac != staged.code_frac ||
        ctx_wr_data.code_freq != staged.code_freq || ctx_wr_data.code_rate != staged.code_freq ||
        ctx_wr_data.epoch != staged.epoch ||
        32'(ctx_wr_data.epoch_tick) != 32'(staged.code_tick) % TICKS_B1I ||
        32'(ctx_wr_data.epoch_mod) != 32'(staged.epoch) % 20 ||
        ctx_wr_data.mode != chan_cfg[channel].mode ||
        ctx_wr_data.spacing_b1i != chan_cfg[channel].spacing_b1i ||
        ctx_wr_data.spacing_b1c != chan_cfg[channel].spacing_b1c ||
        ctx_wr_data.slew_count != '0 || ctx_wr_data.epochs_cur != EPOCHS_W'(1'b1) ||
        !ctx_wr_data.end_next) begin
      start_error($sformatf(
                  "channel %0d (%s): written context differs from the staged one",
                  channel,
                  from_handoff ? "handoff" : "host"
                  ));
    end
  endtask

  // One round: a fresh configuration, then a handoff, a host GO, both at once or
  // the host during a handoff
  task automatic start_round();
    logic [CHAN_W-1:0] handoff_channel;
    logic [CHAN_W-1:0] go_host_channel;
    staging_t handoff_staged;
    staging_t host_staged;
    bit want_handoff;
    bit want_host;
    int unsigned host_delay;
    bit handoff_refused_want;
    bit host_refused_want;
    bit handoff_finished;
    bit host_finished;
    bit host_offered;
    int unsigned cycles;

    track_en = $urandom_range(15, 0) != 0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      chan_cfg[c] = '0;
      chan_cfg[c].mode = mode_e'(($urandom_range(11, 0) == 0) ? 0 : $urandom_range(5, 1));
      chan_cfg[c].spacing_b1i = SPACING_W'($urandom());
      chan_cfg[c].spacing_b1c = SPACING_W'($urandom());
      b1i_ok[c] = $urandom_range(11, 0) != 0;
      pilot_ok[c] = $urandom_range(11, 0) != 0;
      data_ok[c] = $urandom_range(11, 0) != 0;
      case ($urandom_range(
          9, 0
      ))
        0: run_state[c] = RUN_QUEUED;
        1: run_state[c] = RUN_REQUEST;
        2: run_state[c] = RUN_ARMED;
        3, 4: run_state[c] = RUN_RUNNING;
        default: run_state[c] = RUN_STOPPED;
      endcase
    end

    handoff_channel = CHAN_W'($urandom_range(NUM_CHANNELS - 1, 0));
    go_host_channel = CHAN_W'($urandom_range(NUM_CHANNELS - 1, 0));
    handoff_staged = random_staging(chan_cfg[handoff_channel].mode);
    handoff_staged.b1c_phase = '0;
    handoff_staged.b1i_phase = '0;
    host_staged = random_staging(chan_cfg[go_host_channel].mode);
    handoff_refused_want = expect_refused(handoff_channel, handoff_staged);
    host_refused_want = expect_refused(go_host_channel, host_staged);
    want_handoff = $urandom_range(3, 0) != 0;
    want_host = !want_handoff || $urandom_range(1, 0) != 0;
    host_delay = $urandom_range(1, 0) != 0 ? 0 : $urandom_range(4, 1);

    handoff_valid <= want_handoff;
    handoff_start <= to_handoff(handoff_channel, handoff_staged);
    handoff_finished = !want_handoff;
    host_finished = !want_host;
    host_offered = 1'b0;
    cycles = 0;
    while (!(handoff_finished && host_finished)) begin
      if (want_host && !host_offered && cycles == host_delay) begin
        host_valid   <= 1'b1;
        host_channel <= go_host_channel;
        host_staging <= host_staged;
        host_offered = 1'b1;
      end
      @(posedge clk);
      #1;
      cycles++;
      if (cycles > START_TIMEOUT) begin
        start_error("a start was not answered");
        break;
      end
      if (handoff_ready) begin
        if (!handoff_valid || handoff_finished) begin
          start_error("handoff_ready without a waiting handoff");
        end
        if (host_valid && !host_finished && host_delay == 0) begin
          start_error("handoff went ahead of a host GO offered in the same cycle");
        end
        if (handoff_refused != handoff_refused_want) begin
          start_error($sformatf(
                      "handoff of channel %0d: refused %0d, expected %0d",
                      handoff_channel,
                      handoff_refused,
                      handoff_refused_want
                      ));
        end
        start_checks++;
        if (!handoff_refused_want) begin
          check_written(handoff_channel, handoff_staged, 1'b1);
        end else if (go_valid) begin
          start_error("a refused handoff started its channel");
        end
        handoff_finished = 1'b1;
      end
      if (host_done) begin
        if (!host_valid || host_finished) begin
          start_error("host_done without a waiting GO");
        end
        if (host_refused != host_refused_want) begin
          start_error($sformatf(
                      "GO of channel %0d: refused %0d, expected %0d",
                      go_host_channel,
                      host_refused,
                      host_refused_want
                      ));
        end
        start_checks++;
        if (!host_refused_want) begin
          check_written(go_host_channel, host_staged, 1'b0);
        end else if (go_valid) begin
          start_error("a refused GO started its channel");
        end
        host_finished = 1'b1;
      end
      if (go_valid && !handoff_ready && !host_done) begin
        start_error("go_valid without a finished start");
      end
      @(negedge clk);
      if (handoff_finished) handoff_valid <= 1'b0;
      if (host_finished) host_valid <= 1'b0;
    end
    handoff_valid <= 1'b0;
    host_valid <= 1'b0;
    repeat ($urandom_range(2, 0)) @(posedge clk);
  endtask

  initial begin
    start_errors = 0;
    start_checks = 0;
    starts_done = 1'b0;
    track_en = 1'b0;
    chan_cfg = '0;
    b1i_ok = '0;
    pilot_ok = '0;
    data_ok = '0;
    run_state = '{default: RUN_STOPPED};
    host_valid = 1'b0;
    host_channel = '0;
    host_staging = '0;
    handoff_valid = 1'b0;
    handoff_start = '0;
    wait (rst_n === 1'b1);
    @(negedge clk);
    for (int unsigned round = 0; round < START_ROUNDS; round++) begin
      start_round();
      @(negedge clk);
    end
    starts_done = 1'b1;
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

// Assertions on the handshake and the start context of lnt_chan_seq_handoff
module lnt_chan_seq_handoff_chk
  import lnt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   start_valid,
    input logic                   start_ready,
    // the channel and Doppler are checked, the code phase and S0 by the unit bench
    /* verilator lint_off UNUSEDSIGNAL */
    input acq_res_t               result,
    /* verilator lint_on UNUSEDSIGNAL */
    input mode_e                  mode,
    input logic     [ FREQ_W-1:0] f_sc,
    input logic     [INDEX_W-1:0] index,
    input logic                   done_valid,
    input logic                   done_ready,
    input handoff_t               start
);

  localparam int unsigned LATENCY_MAX = 256;
  localparam logic [INDEX_W-1:0] START_LEAD = INDEX_W'(4096);
  localparam int unsigned BUSY_W = 10;

  // The request as accepted
  mode_e mode_q;
  logic [CHAN_W-1:0] channel_q;
  logic [FREQ_W-1:0] doppler_q;
  logic [FREQ_W-1:0] f_sc_q;
  logic [INDEX_W-1:0] index_q;
  logic legacy;
  logic b1i_from_b1c;
  logic [TICK_W:0] epoch_first_tick;
  logic [TICK_W:0] epoch_end_tick;
  logic [BUSY_W-1:0] busy_cycles_q;

  default clocking cb @(posedge clk);
  endclocking

  always_ff @(posedge clk) begin
    if (start_valid && start_ready) begin
      mode_q <= mode;
      channel_q <= result.channel;
      doppler_q <= result.doppler;
      f_sc_q <= f_sc;
      index_q <= index;
    end
  end

  // Cycles from the acceptance to done_valid
  always_ff @(posedge clk) begin
    if (!rst_n || start_ready || done_valid) begin
      busy_cycles_q <= '0;
    end else if (busy_cycles_q != '1) begin
      busy_cycles_q <= busy_cycles_q + 1'b1;
    end
  end

  assign legacy = mode_q == MODE_B1I_LEGACY;
  assign b1i_from_b1c = (mode_q == MODE_B1I_BPSK_LIKE) || (mode_q == MODE_JOINT);
  assign epoch_first_tick = (TICK_W + 1)'(start.epoch) * (TICK_W + 1)'(TICKS_B1I);
  assign epoch_end_tick = epoch_first_tick + (TICK_W + 1)'(TICKS_B1I);

  // One request at a time, its result held until taken
  a_one_at_a_time :
  assert property (disable iff (!rst_n) !(start_ready && done_valid));

  a_ready_known :
  assert property (disable iff (!rst_n) !$isunknown({start_ready, done_valid}));

  a_done_held :
  assert property (disable iff (!rst_n) rst_n && (done_valid && !done_ready) |=> done_valid && $stable(start));

  a_latency :
  assert property (disable iff (!rst_n) busy_cycles_q <= BUSY_W'(LATENCY_MAX));

  a_free_after_done :
  assert property (disable iff (!rst_n) rst_n && (done_valid && done_ready) |=> start_ready);

  // Start sample, tick range, epoch and the words that need no multiply
  a_start_sample :
  assert property (disable iff (!rst_n) done_valid |->
      start.channel == channel_q && start.start == index_q + START_LEAD);

  a_tick_range :
  assert property (disable iff (!rst_n) done_valid |->
      32'(start.tick) < (legacy ? TICKS_B1I : TICKS_B1C));

  a_epoch :
  assert property (disable iff (!rst_n) done_valid |->
      (legacy ? (start.epoch == '0) :
       ((TICK_W + 1)'(start.tick) >= epoch_first_tick &&
        (TICK_W + 1)'(start.tick) < epoch_end_tick)));

  a_words :
  assert property (disable iff (!rst_n) done_valid |->
      (legacy ? (start.b1c_freq == '0 && start.b1i_freq == doppler_q - f_sc_q) :
       (start.b1c_freq == doppler_q && (b1i_from_b1c || start.b1i_freq == '0))));

  for (genvar m = 1; m <= 5; m++) begin : g_mode
    c_mode :
    cover property (disable iff (!rst_n) done_valid && done_ready && (mode_q == mode_e'(m)));
  end

  c_done_waits :
  cover property (disable iff (!rst_n) done_valid && !done_ready);

  c_offered_while_busy :
  cover property (disable iff (!rst_n) start_valid && !start_ready);

endmodule

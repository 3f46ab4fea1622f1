// Assertions on lnt_meas: bank protocol, epoch accounting, record order and
// content, and the combined delay window
module lnt_meas_chk
  import lnt_pkg::*;
  import lnt_meas_pkg::*;
#(
    parameter int unsigned HOLD_MAX = 64
) (
    input logic clk,
    input logic rst_n,

    // Latch banks
    input logic                 latch_epoch,
    input logic   [INDEX_W-1:0] latch_epoch_index,
    input logic                 latch_missed,
    input logic                 latch_pending,
    input logic                 latch_reader_busy,
    input logic                 latch_rd_en,
    input logic   [ CHAN_W-1:0] latch_rd_channel,
    input logic                 latch_rd_valid,
    input latch_t               latch_rd_data,
    input logic                 latch_done,

    // Records
    input logic      rec_valid,
    input logic      rec_ready,
    input meas_rec_t rec,

    // Unit state and events
    input logic                   busy,
    input logic                   enable,
    input logic [EVENT_INC_W-1:0] meas_overrun,
    input logic                   meas_epoch
);

  localparam logic [63:0] FRAME_FIXED = 64'(FRAME_TS) << FRAC_W;
  localparam logic [63:0] HALF_TS = 64'd1 << (FRAC_W - 1);
  localparam logic [FRAC_W-1:0] HALF_FRAC = {1'b1, {(FRAC_W - 1) {1'b0}}};
  localparam int unsigned HOLD_W = $clog2(HOLD_MAX + 1);

  logic held_q;
  logic [HOLD_W-1:0] hold_cycles_q;
  logic accept;
  logic pop;
  logic [CHAN_W-1:0] return_channel_q;
  logic record_en_q;
  logic [INDEX_W-1:0] index_q;
  logic [NUM_CHANNELS-1:0] expected_q;
  logic [NUM_CHANNELS-1:0] below_rec;
  latch_t latched_q[NUM_CHANNELS];

  default clocking cb @(posedge clk);
  endclocking

  // Combined delay within half a T_s of the code delay, around the frame
  function automatic logic delay_in_window(logic [EPOCH_W-1:0] epoch, logic [TICK_W-1:0] tick,
                                           logic [FRAC_W-1:0] frac, logic [COMB_INT_W-1:0] comb_int,
                                           logic [FRAC_W-1:0] comb_frac);
    logic [63:0] ticks;
    logic [63:0] code;
    logic [63:0] comb;
    logic [63:0] offset;
    ticks  = 64'(epoch) * TICKS_B1I + 64'(tick % TICK_W'(TICKS_B1I));
    code   = TS_PER_TICK * ((ticks << FRAC_W) + 64'(frac));
    comb   = (64'(comb_int) << FRAC_W) + 64'(comb_frac);
    offset = (comb + FRAME_FIXED - code) % FRAME_FIXED;
    return (offset <= HALF_TS) || (offset > FRAME_FIXED - HALF_TS);
  endfunction

  // Fraction of the combined delay is the subcarrier delay s
  function automatic logic [FRAC_W-1:0] subcarrier_delay(logic [PHASE_W-1:0] b1c_phase,
                                                         logic [PHASE_W-1:0] b1i_phase);
    logic [PHASE_W-1:0] diff;
    diff = b1c_phase - b1i_phase;
    return (diff << 1) - HALF_FRAC;
  endfunction

  assign accept = latch_epoch;
  assign pop = rec_valid && rec_ready;

  // Banks held by the latch from its epoch until released
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      hold_cycles_q <= '0;
    end else begin
      if (latch_epoch) begin
        held_q <= 1'b1;
      end else if (latch_done) begin
        held_q <= 1'b0;
      end
      hold_cycles_q <= held_q ? hold_cycles_q + 1'b1 : '0;
    end
  end

  // Channels still owed a record, with their latched state
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      below_rec[c] = c < 32'(rec.channel);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_channel_q <= '0;
      record_en_q <= 1'b0;
      index_q <= '0;
      expected_q <= '0;
    end else begin
      if (latch_rd_en) begin
        return_channel_q <= latch_rd_channel;
      end
      if (accept) begin
        record_en_q <= enable;
        index_q <= latch_epoch_index;
      end
      if (latch_rd_valid && latch_rd_data.active && record_en_q) begin
        expected_q[return_channel_q] <= 1'b1;
      end
      if (pop) begin
        expected_q[rec.channel] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (latch_rd_valid) begin
      latched_q[return_channel_q] <= latch_rd_data;
    end
  end

  // Bank protocol
  a_epoch_pulse :
  assert property (disable iff (!rst_n) rst_n && (latch_epoch) |=> !latch_epoch);

  a_epoch_banks_free :
  assert property (disable iff (!rst_n) latch_epoch |-> !held_q);

  a_done_held :
  assert property (disable iff (!rst_n) latch_done |-> held_q);

  a_banks_released :
  assert property (disable iff (!rst_n) hold_cycles_q < HOLD_W'(HOLD_MAX));

  a_epoch_reader_idle :
  assert property (disable iff (!rst_n) latch_epoch |-> !latch_reader_busy);

  a_read_latency :
  assert property (disable iff (!rst_n) latch_rd_valid == $past(latch_rd_en));

  a_read_while_held :
  assert property (disable iff (!rst_n) latch_rd_en |-> held_q && busy);

  a_latch_range :
  assert property (disable iff (!rst_n) latch_rd_valid && latch_rd_data.active |->
      (latch_rd_data.epoch < EPOCH_W'(EPOCHS_PER_FRAME)) &&
      (latch_rd_data.code_tick < TICK_W'(TICKS_B1C)));

  // Epoch accounting
  a_epoch_event :
  assert property (disable iff (!rst_n) meas_epoch == $past(accept));

  a_overrun_event :
  assert property (disable iff (!rst_n) meas_overrun == $past(EVENT_INC_W'(latch_missed)));

  a_missed_while_busy :
  assert property (disable iff (!rst_n) latch_missed |-> $past(busy));

  a_taken_while_idle :
  assert property (disable iff (!rst_n) $rose(latch_pending) |-> $past(!busy));

  a_busy_covers_banks :
  assert property (disable iff (!rst_n) busy == (latch_reader_busy || latch_pending));

  a_reader_from_epoch :
  assert property (disable iff (!rst_n) $rose(latch_reader_busy) |-> $past(latch_epoch));

  a_all_records_out :
  assert property (disable iff (!rst_n) $fell(busy) |-> expected_q == '0);

  // Records
  a_rec_valid_known :
  assert property (disable iff (!rst_n) !$isunknown(rec_valid));

  a_rec_stable :
  assert property (disable iff (!rst_n) rst_n && (rec_valid && !rec_ready) |=> rec_valid && $stable(rec));

  a_rec_busy :
  assert property (disable iff (!rst_n) rec_valid |-> busy);

  a_rec_expected :
  assert property (disable iff (!rst_n) pop |-> expected_q[rec.channel]);

  a_rec_ascending :
  assert property (disable iff (!rst_n) pop |-> (expected_q & below_rec) == '0);

  a_rec_latched :
  assert property (disable iff (!rst_n) pop |->
      (rec.gen == latched_q[rec.channel].gen) &&
      (rec.epoch == latched_q[rec.channel].epoch) &&
      (rec.code_tick == latched_q[rec.channel].code_tick) &&
      (rec.code_frac == latched_q[rec.channel].code_frac) &&
      (rec.b1c_phase == latched_q[rec.channel].b1c_phase) &&
      (rec.b1c_cycles == latched_q[rec.channel].b1c_cycles) &&
      (rec.b1c_freq == latched_q[rec.channel].b1c_freq) &&
      (rec.b1i_phase == latched_q[rec.channel].b1i_phase) &&
      (rec.b1i_cycles == latched_q[rec.channel].b1i_cycles) &&
      (rec.b1i_freq == latched_q[rec.channel].b1i_freq) &&
      (rec.index == index_q));

  a_comb_valid_coherent :
  assert property (disable iff (!rst_n) pop |-> rec.comb_valid == (rec.state == STATE_COHERENT));

  // Combined delay
  a_delay_frac :
  assert property (disable iff (!rst_n) pop |-> rec.comb_frac == subcarrier_delay(
      rec.b1c_phase, rec.b1i_phase
  ));

  a_delay_frame :
  assert property (disable iff (!rst_n) pop |-> rec.comb_int < COMB_INT_W'(FRAME_TS));

  a_delay_window :
  assert property (disable iff (!rst_n) pop |-> delay_in_window(
      rec.epoch, rec.code_tick, rec.code_frac, rec.comb_int, rec.comb_frac
  ));

  c_overrun :
  cover property (disable iff (!rst_n) meas_overrun != '0);

  c_missed_in_bank_window :
  cover property (disable iff (!rst_n) latch_missed && latch_pending && !latch_reader_busy);

  c_rec_stall :
  cover property (disable iff (!rst_n) rec_valid && !rec_ready);

endmodule

// Assertions on lnt_disc: handshakes, one record out per integration in, in
// order with its fields, the sampled PLL prompt, and the fixed schedule
module lnt_disc_chk
  import lnt_pkg::*;
  import lnt_disc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                     intg_valid,
    input logic                     intg_ready,
    input intg_t                    intg,
    input logic                     disc_valid,
    input logic                     disc_ready,
    input disc_t                    disc,
    input logic  [NUM_CHANNELS-1:0] single_epoch,
    input logic  [NUM_CHANNELS-1:0] pilot_confirmed,
    input logic  [NUM_CHANNELS-1:0] seq_busy,

    // Schedule inside the unit
    input logic                      start,
    input logic                      held,
    input logic [      PERIOD_W-1:0] phase,
    input logic [NUM_DISC_SLOTS-1:0] busy,
    input logic [SMOOTH_SHIFT_W-1:0] lock_shift,
    input logic                      cordic_in_valid,
    input logic                      cordic_out_valid,
    input logic [   DISC_SLOT_W-1:0] cordic_out_slot,
    input logic                      front_issue,
    input logic                      dll_issue,
    input logic                      pll_metric_issue,
    input logic                      sc_metric_issue,
    input logic                      cn0_valid,
    input logic [   DISC_SLOT_W-1:0] cn0_slot
);

  localparam int unsigned BOARD_DEPTH = 2 * NUM_DISC_SLOTS;
  localparam int unsigned BOARD_W = $clog2(BOARD_DEPTH);
  localparam angle_t FLL_LONG_LIMIT = angle_t'(1) <<< 29;

  // Cycles from the take to the record's last result
  localparam int unsigned DONE_DELAY = AT_DONE - AT_TAKE;

  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    logic [EPOCHS_W-1:0] epochs;
    mode_e mode;
    logic first;
    logic underrun;
    logic lost;
    wipe_t wipe;
    force_t in_force;
    intg_sum_t prompt_i_re;
    intg_sum_t prompt_i_im;
  } fields_t;

  typedef struct packed {
    logic pref_pilot;
    logic four_quadrant;
  } prompt_choice_t;

  fields_t taken_q[BOARD_DEPTH];
  prompt_choice_t chosen_q[BOARD_DEPTH];
  int unsigned taken_cycle_q[BOARD_DEPTH];
  logic [BOARD_W-1:0] take_ptr_q;
  logic [BOARD_W-1:0] start_ptr_q;
  logic [BOARD_W-1:0] give_ptr_q;
  int held_q;
  int unsigned cycle_q;
  logic [NUM_CHANNELS-1:0] inside_q;
  logic [NUM_CHANNELS-1:0] started_q;
  logic [CORDIC_LATENCY-1:0] cordic_line_q;

  logic take;
  logic give;
  fields_t taken;
  fields_t given;
  prompt_choice_t chosen;
  logic channel_ok;

  assign take = intg_valid && intg_ready;
  assign give = disc_valid && disc_ready;
  assign channel_ok = intg.channel < CHAN_W'(NUM_CHANNELS);

  assign taken = fields_t'{
          channel: intg.channel,
          gen: intg.gen,
          epoch: intg.epoch,
          epochs: intg.epochs,
          mode: intg.mode,
          first: intg.first,
          underrun: intg.underrun,
          lost: intg.lost,
          wipe: intg.wipe,
          in_force: intg.in_force,
          prompt_i_re: intg.sum_i[CORR_B1I_P],
          prompt_i_im: intg.sum_q[CORR_B1I_P]
      };

  assign given = fields_t'{
          channel: disc.channel,
          gen: disc.gen,
          epoch: disc.epoch,
          epochs: disc.epochs,
          mode: disc.mode,
          first: disc.first,
          underrun: disc.underrun,
          lost: disc.lost,
          wipe: disc.wipe,
          in_force: disc.in_force,
          prompt_i_re: disc.prompt_i_re,
          prompt_i_im: disc.prompt_i_im
      };

  // PLL prompt by the rule of the discriminator sources
  always_comb begin
    chosen = '0;
    if ((intg.mode == MODE_B1C_PILOT) || (intg.mode == MODE_B1C_DATA_PILOT)) begin
      chosen.pref_pilot = 1'b1;
    end
    if ((intg.mode == MODE_B1I_BPSK_LIKE) || (intg.mode == MODE_JOINT)) begin
      chosen.pref_pilot = !(channel_ok && single_epoch[intg.channel]);
    end
    chosen.four_quadrant = chosen.pref_pilot && channel_ok && pilot_confirmed[intg.channel];
  end

  // Scoreboard
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_ptr_q <= '0;
      start_ptr_q <= '0;
      give_ptr_q <= '0;
      held_q <= 0;
      cycle_q <= 0;
      inside_q <= '0;
      started_q <= '0;
      cordic_line_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (start) begin
        chosen_q[start_ptr_q] <= chosen;
        start_ptr_q <= start_ptr_q + 1'b1;
        if (channel_ok) begin
          started_q[intg.channel] <= 1'b1;
        end
      end
      if (take) begin
        taken_q[take_ptr_q] <= taken;
        taken_cycle_q[take_ptr_q] <= cycle_q;
        take_ptr_q <= take_ptr_q + 1'b1;
        if (channel_ok) begin
          inside_q[intg.channel] <= 1'b1;
        end
      end
      if (give) begin
        give_ptr_q <= give_ptr_q + 1'b1;
        if (disc.channel < CHAN_W'(NUM_CHANNELS)) begin
          inside_q[disc.channel]  <= 1'b0;
          started_q[disc.channel] <= 1'b0;
        end
      end
      held_q <= held_q + int'(take) - int'(give);
      cordic_line_q <= {cordic_line_q[CORDIC_LATENCY-2:0], cordic_in_valid};
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Handshakes, low from the first reset edge on
  a_ready_low_in_reset :
  assert property (!rst_n |=> !intg_ready && !disc_valid);

  a_known_handshakes :
  assert property (disable iff (!rst_n) !$isunknown({intg_ready, disc_valid}));

  a_disc_known :
  assert property (disable iff (!rst_n) disc_valid |-> !$isunknown(disc));

  // The integration is read in place until it is taken
  a_intg_held :
  assert property (disable iff (!rst_n) rst_n && (intg_valid && !intg_ready) |=> intg_valid && $stable(intg));

  a_disc_held :
  assert property (disable iff (!rst_n) rst_n && (disc_valid && !disc_ready) |=> disc_valid && $stable(disc));

  a_ready_needs_valid :
  assert property (disable iff (!rst_n) intg_ready |-> intg_valid);

  // One record out per integration in, in order, with its own fields
  a_no_record_without_integration :
  assert property (disable iff (!rst_n) disc_valid |-> held_q > 0);

  a_fields_in_order :
  assert property (disable iff (!rst_n) give |-> given == taken_q[give_ptr_q]);

  a_prompt_choice :
  assert property (disable iff (!rst_n)
      give |-> disc.pref_pilot == chosen_q[give_ptr_q].pref_pilot &&
      disc.pll_four_quadrant == chosen_q[give_ptr_q].four_quadrant);

  // One-epoch FLL: within an eighth of a cycle, and 0 without a one-epoch
  // predecessor
  a_fll_long_range :
  assert property (disable iff (!rst_n)
      disc_valid |-> (disc.e_fll_long >= -FLL_LONG_LIMIT) && (disc.e_fll_long <= FLL_LONG_LIMIT));

  a_fll_long_zero :
  assert property (disable iff (!rst_n)
      disc_valid && (disc.first || (disc.epochs != EPOCHS_W'(1'b1))) |-> disc.e_fll_long == '0);

  a_held_limit :
  assert property (disable iff (!rst_n) held_q <= int'(NUM_DISC_SLOTS));

  // Every record is complete a fixed time after it is taken
  a_record_done :
  assert property (disable iff (!rst_n)
      held_q > 0 && (cycle_q - taken_cycle_q[give_ptr_q] >= DONE_DELAY) |-> disc_valid);

  // One record of a channel at a time, here or in lnt_chan_seq
  a_one_record_per_channel :
  assert property (disable iff (!rst_n) take && channel_ok |-> !inside_q[intg.channel]);

  a_start_channel_free :
  assert property (disable iff (!rst_n)
      start && channel_ok |-> !started_q[intg.channel] && !seq_busy[intg.channel]);

  // The hold is exactly the channel's own flags, so other channels pass
  a_held_own_channel :
  assert property (disable iff (!rst_n)
      intg_valid && channel_ok |->
      held == (started_q[intg.channel] || seq_busy[intg.channel]));

  a_held_not_started :
  assert property (disable iff (!rst_n) held |-> !start);

  c_same_channel_held :
  cover property (disable iff (!rst_n) intg_valid && held && (phase == '0));

  c_held_by_sequencer :
  cover property (disable iff (!rst_n)
      intg_valid && channel_ok && seq_busy[intg.channel] && !started_q[intg.channel]);

  // Schedule
  a_start_in_phase :
  assert property (disable iff (!rst_n) start |-> phase == '0);

  a_one_cordic_issue :
  assert property (disable iff (!rst_n) $onehot0(
      {front_issue, dll_issue, pll_metric_issue, sc_metric_issue}
  ));

  a_cordic_latency :
  assert property (disable iff (!rst_n) cordic_out_valid == cordic_line_q[CORDIC_LATENCY-1]);

  a_result_slot_busy :
  assert property (disable iff (!rst_n) cordic_out_valid |-> busy[cordic_out_slot]);

  a_cn0_slot_busy :
  assert property (disable iff (!rst_n) cn0_valid |-> busy[cn0_slot]);

  a_shift_range :
  assert property (disable iff (!rst_n) lock_shift >= 4'd1 && lock_shift <= 4'd10);

  c_backpressure :
  cover property (disable iff (!rst_n) disc_valid && !disc_ready);

  c_all_slots_busy :
  cover property (disable iff (!rst_n) busy == '1);

  c_four_quadrant :
  cover property (disable iff (!rst_n) give && disc.pll_four_quadrant);

endmodule

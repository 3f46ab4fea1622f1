// Record pipeline of the channel sequencer. Each discriminator record passes
// six stages that form the lock flags, the pilot polarity sum, the ambiguity
// window and, for bit sync, the transition bit of consecutive B1I prompts,
// the scores of the 20 NH offsets and their ranking. In the last stage, the
// update stage, the control decides what the record does and the histories
// here are written. A channel's next record arrives only after its previous
// one has left, so a history read in an early stage is still current at the
// update stage.
module lnt_chan_seq_pipe
  import lnt_pkg::*;
  import lnt_chan_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    in_valid,
    input seq_in_t in_rec,

    input seq_thr_t                    thr,
    input logic     [     DWELL_W-1:0] ambig_epochs,
    input logic     [      FREQ_W-1:0] f_sc,
    input logic     [  MAX_EPOCHS-1:0] nh_code,
    input logic     [NUM_CHANNELS-1:0] reg_nh_valid,
    input logic     [NUM_CHANNELS-1:0] reg_sec_valid,

    // Update stage, answered by the control in the same cycle
    output logic                    upd_valid,
    output seq_rec_t                upd_rec,
    output logic [NUM_CHANNELS-1:0] upd_select,
    input  logic                    upd_current,
    input  logic                    upd_acts,
    input  logic                    upd_locked,
    input  logic                    upd_commit,
    input  logic                    upd_confirmed,
    input  logic                    upd_ambiguity,
    output logic                    upd_ambig_pass,
    output logic                    upd_step_b1c,
    output logic                    upd_pilot_confirm,
    output logic                    upd_pilot_clear,
    output logic                    upd_bit_sync,

    // NH phase found by bit sync
    output logic                   phase_wr_valid,
    output logic [     CHAN_W-1:0] phase_wr_channel,
    output logic [NH_OFFSET_W-1:0] phase_wr_offset
);

  // Re(P_E conj(P_E-1)) is formed from the 9 x 9 products of the bytes
  localparam int unsigned LIMB_W = 8;
  localparam int unsigned LIMBS = INTG_W / LIMB_W;
  localparam int unsigned PART_W = 2 * (LIMB_W + 1);
  localparam int unsigned DOT_W = 2 * INTG_W + 2;
  localparam int unsigned RESID_W = 32;
  localparam int unsigned RESID_HALF_W = RESID_W / 2;
  localparam int unsigned RESID_PRODUCT_W = RESID_HALF_W + EPOCHS_W + 1;
  localparam int unsigned PAIRS_W = 7;
  // An open window holds at most 9 epochs, so 9 + 31 fits
  localparam int unsigned PILOT_EPOCHS_W = 6;
  localparam int unsigned RANK_LEAVES = 32;
  localparam int unsigned RANK_LEVELS = 5;
  localparam int unsigned EARLY_LEVELS = 2;
  localparam int unsigned EARLY_NODES = RANK_LEAVES >> EARLY_LEVELS;
  localparam logic [EPOCHS_W-1:0] ONE_EPOCH = 1;
  localparam logic [EPOCH_W-1:0] FRAME_LAST = EPOCH_W'(EPOCHS_PER_FRAME - 1);

  // floor(T / 20) as (T * 52429) >> 20, exact for every epoch tag below 18,000
  localparam int unsigned TWENTIETH = 52429;
  localparam int unsigned TWENTIETH_SHIFT = 20;
  localparam int unsigned TWENTIETH_PRODUCT_W = EPOCH_W + 16;
  localparam int unsigned RESIDUE_W = 5;

  typedef logic [SCORE_W-1:0] score_t;
  typedef logic signed [PILOT_SUM_W-1:0] pilot_sum_t;
  typedef logic [RESIDUE_W-1:0] offset_t;

  // The best score less the margin travels with the best, so the margin test
  // needs no subtraction after the ranking
  typedef struct packed {
    score_t  best;
    score_t  best_floor;
    offset_t index;
    score_t  second;
  } rank_t;

  // Channel history for bit sync, and whether this record starts a new one
  typedef struct packed {
    logic fresh;
    logic pair_ok;
  } hist_t;

  typedef struct packed {
    pilot_sum_t sum;
    logic [PILOT_EPOCHS_W-1:0] epochs;
    logic complete;
    logic step_pending;
  } pilot_t;

  typedef logic signed [AMBIG_SUM_W-1:0] ambig_sum_t;
  typedef logic signed [RESID_PRODUCT_W-1:0] resid_product_t;

  // Ambiguity window of a record, summed in stage 2 and tested in stage 3
  typedef struct packed {
    ambig_sum_t sum;
    logic [AMBIG_EPOCHS_W-1:0] epochs;
    logic complete;
    logic pass;
  } ambig_t;

  typedef logic signed [PART_W-1:0] part_t;
  typedef part_t [LIMBS-1:0][LIMBS-1:0] parts_t;

  // Histories, read in stages 1 and 3 and written in stages 1 and 6
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] seen_gen_q;
  logic [NUM_CHANNELS-1:0] prev_ok_q;
  logic [NUM_CHANNELS-1:0][EPOCH_W-1:0] prev_epoch_q;
  intg_sum_t [NUM_CHANNELS-1:0] prev_re_q;
  intg_sum_t [NUM_CHANNELS-1:0] prev_im_q;
  score_t [NUM_CHANNELS-1:0][NH_LENGTH-1:0] scores_q;
  logic [NUM_CHANNELS-1:0][PAIRS_W-1:0] pairs_q;
  pilot_sum_t [NUM_CHANNELS-1:0] pilot_sum_q;
  logic [NUM_CHANNELS-1:0][PILOT_EPOCHS_W-1:0] pilot_epochs_q;
  logic [NUM_CHANNELS-1:0] step_pending_q;
  ambig_sum_t [NUM_CHANNELS-1:0] ambig_sum_q;
  logic [NUM_CHANNELS-1:0][AMBIG_EPOCHS_W-1:0] ambig_epochs_q;

  logic s1_valid_q;
  seq_in_t s1_q;

  logic s2_valid_q;
  seq_rec_t s2_rec_q;
  hist_t s2_hist_q;
  pilot_t s2_pilot_q;
  logic [RESIDUE_W-1:0] s2_epoch_low_q;
  logic [RESIDUE_W-1:0] s2_quotient_q;
  intg_sum_t s2_re_q;
  intg_sum_t s2_im_q;
  intg_sum_t s2_prev_re_q;
  intg_sum_t s2_prev_im_q;
  ambig_sum_t s2_ambig_base_q;
  resid_product_t s2_ambig_low_q;
  resid_product_t s2_ambig_high_q;
  logic [AMBIG_EPOCHS_W-1:0] s2_ambig_epochs_q;

  logic s3_valid_q;
  seq_rec_t s3_rec_q;
  hist_t s3_hist_q;
  pilot_t s3_pilot_q;
  offset_t s3_residue_q;
  parts_t s3_re_parts_q;
  parts_t s3_im_parts_q;
  ambig_t s3_ambig_q;

  logic s4_valid_q;
  seq_rec_t s4_rec_q;
  hist_t s4_hist_q;
  pilot_t s4_pilot_q;
  logic s4_flip_q;
  logic [NH_LENGTH-1:0] s4_expect_q;
  logic [NH_LENGTH-1:0] s4_skip_q;
  ambig_t s4_ambig_q;
  score_t [NH_LENGTH-1:0] s4_scores_q;
  logic [PAIRS_W-1:0] s4_pairs_q;

  logic s5_valid_q;
  seq_rec_t s5_rec_q;
  hist_t s5_hist_q;
  pilot_t s5_pilot_q;
  score_t [NH_LENGTH-1:0] s5_scores_q;
  rank_t [EARLY_NODES-1:0] s5_rank_q;
  logic [PAIRS_W-1:0] s5_pairs_q;
  logic s5_done_q;
  ambig_t s5_ambig_q;

  logic s6_valid_q;
  seq_rec_t s6_rec_q;
  logic [NUM_CHANNELS-1:0] s6_select_q;
  hist_t s6_hist_q;
  pilot_t s6_pilot_q;
  score_t [NH_LENGTH-1:0] s6_scores_q;
  logic [PAIRS_W-1:0] s6_pairs_q;
  logic s6_done_q;
  logic s6_pass_q;
  offset_t s6_offset_q;
  ambig_t s6_ambig_q;

  logic phase_wr_valid_q;
  logic [CHAN_W-1:0] phase_wr_channel_q;
  offset_t phase_wr_offset_q;

  // Stage 1
  logic [CHAN_W-1:0] s1_channel;
  seq_rec_t s1_rec;
  hist_t s1_hist;
  pilot_t s1_pilot;
  logic [PILOT_EPOCHS_W-1:0] s1_pilot_epochs_base;
  logic [EPOCH_W-1:0] s1_prev_next;
  logic [GEN_W-1:0] s1_seen_gen;
  logic s1_prev_ok;
  logic [EPOCH_W-1:0] s1_prev_epoch;
  intg_sum_t s1_prev_re;
  intg_sum_t s1_prev_im;
  pilot_sum_t s1_pilot_sum;
  logic [PILOT_EPOCHS_W-1:0] s1_pilot_epochs;
  logic s1_step_pending;
  ambig_sum_t s1_ambig_sum;
  logic [AMBIG_EPOCHS_W-1:0] s1_ambig_epochs;
  logic [FREQ_W-1:0] s1_doppler;

  // The remainder is below 20, so it is formed modulo 32 from the low bits of the quotient
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TWENTIETH_PRODUCT_W-1:0] s1_twentieth_product;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 2
  logic [RESIDUE_W-1:0] s2_remainder;
  offset_t s2_residue;
  ambig_t s2_ambig;

  // Stage 3
  ambig_sum_t s3_ambig_limit;
  ambig_t s3_ambig;
  logic signed [DOT_W-1:0] s3_dot;
  logic [NH_LENGTH-1:0] s3_transitions;
  logic [NH_LENGTH-1:0] s3_expect;
  logic [NH_LENGTH-1:0] s3_skip;

  // Stage 4
  logic [CHAN_W-1:0] s3_channel;
  score_t [NH_LENGTH-1:0] s3_scores;
  logic [PAIRS_W-1:0] s3_pairs;
  score_t [NH_LENGTH-1:0] s4_scores;
  rank_t [EARLY_LEVELS:0][RANK_LEAVES-1:0] s4_rank;

  // Stage 5
  rank_t [RANK_LEVELS:EARLY_LEVELS][RANK_LEAVES-1:0] s5_rank;

  // Stage 6
  logic [CHAN_W-1:0] s6_channel;
  logic s6_reg_nh_valid;
  logic s6_reg_sec_valid;
  logic s6_sync_reset;
  logic s6_sync_count;
  logic s6_pilot_run;
  logic s6_pilot_close;
  logic s6_negative;
  logic s6_write;
  logic s6_ambig_run;

  // The top bytes carry the sign, the others are unsigned
  function automatic parts_t split_product(intg_sum_t a, intg_sum_t b);
    logic signed [LIMB_W:0] a_limb;
    logic signed [LIMB_W:0] b_limb;
    parts_t parts;
    for (int unsigned i = 0; i < LIMBS; i++) begin
      a_limb = $signed({(i == LIMBS - 1) && a[INTG_W-1], a[i*LIMB_W+:LIMB_W]});
      for (int unsigned j = 0; j < LIMBS; j++) begin
        b_limb = $signed({(j == LIMBS - 1) && b[INTG_W-1], b[j*LIMB_W+:LIMB_W]});
        parts[i][j] = a_limb * b_limb;
      end
    end
    return parts;
  endfunction

  function automatic logic signed [DOT_W-1:0] join_product(parts_t parts);
    logic signed [DOT_W-1:0] sum;
    sum = '0;
    for (int unsigned i = 0; i < LIMBS; i++) begin
      for (int unsigned j = 0; j < LIMBS; j++) begin
        sum = sum + (DOT_W'(parts[i][j]) <<< ((i + j) * LIMB_W));
      end
    end
    return sum;
  endfunction

  // One half of r times N_cur. The halves are summed with the window in
  // stage 2, because a single product has a carry chain that does not fit
  // behind the stage 1 register.
  function automatic resid_product_t resid_times_epochs(logic signed [RESID_HALF_W:0] half,
                                                        logic [EPOCHS_W-1:0] epochs);
    return resid_product_t'(half) * resid_product_t'(signed'({1'b0, epochs}));
  endfunction

  function automatic score_t score_max(score_t a, score_t b);
    return (a >= b) ? a : b;
  endfunction

  // The lower half holds the lower offsets, so it keeps a tie
  function automatic rank_t rank_merge(rank_t lower, rank_t upper);
    rank_t merged;
    if (lower.best >= upper.best) begin
      merged.best = lower.best;
      merged.best_floor = lower.best_floor;
      merged.index = lower.index;
      merged.second = score_max(lower.second, upper.best);
    end else begin
      merged.best = upper.best;
      merged.best_floor = upper.best_floor;
      merged.index = upper.index;
      merged.second = score_max(upper.second, lower.best);
    end
    return merged;
  endfunction

  //--------------------------------------------------------------------------
  // Stage 1, lock flags, history and pilot sum

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_q <= in_rec;
    end
  end

  assign s1_channel = s1_q.channel;

  assign s1_rec = seq_rec_t'{
          channel: s1_q.channel,
          gen: s1_q.gen,
          epochs: s1_q.epochs,
          mode: s1_q.mode,
          nh_valid: s1_q.nh_valid,
          sec_valid: s1_q.sec_valid,
          pll_ok: s1_q.pll_metric >= thr.pll_lock,
          code_ok: s1_q.cn0 >= thr.code_lock,
          sc_ok: s1_q.sc_metric >= thr.sc_lock,
          cn0: s1_q.cn0,
          doppler: s1_doppler
      };

  // Doppler the search would center on after a loss in this integration
  assign s1_doppler = (s1_q.mode == MODE_B1I_LEGACY) ? s1_q.doppler + f_sc : s1_q.doppler;

  // History select, by compare so that no read passes the end of an array
  always_comb begin
    s1_seen_gen = '0;
    s1_prev_ok = 1'b0;
    s1_prev_epoch = '0;
    s1_prev_re = '0;
    s1_prev_im = '0;
    s1_pilot_sum = '0;
    s1_pilot_epochs = '0;
    s1_step_pending = 1'b0;
    s1_ambig_sum = '0;
    s1_ambig_epochs = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (s1_channel == CHAN_W'(c)) begin
        s1_seen_gen = seen_gen_q[c];
        s1_prev_ok = prev_ok_q[c];
        s1_prev_epoch = prev_epoch_q[c];
        s1_prev_re = prev_re_q[c];
        s1_prev_im = prev_im_q[c];
        s1_pilot_sum = pilot_sum_q[c];
        s1_pilot_epochs = pilot_epochs_q[c];
        s1_step_pending = step_pending_q[c];
        s1_ambig_sum = ambig_sum_q[c];
        s1_ambig_epochs = ambig_epochs_q[c];
      end
    end
  end

  // A pair is two one-epoch integrations with consecutive tags in one run
  assign s1_prev_next = (s1_prev_epoch == FRAME_LAST) ? '0 : s1_prev_epoch + 1'b1;
  assign s1_hist.fresh = s1_q.first || (s1_seen_gen != s1_q.gen);
  assign s1_hist.pair_ok = !s1_hist.fresh && s1_prev_ok &&
      (s1_q.epochs == ONE_EPOCH) && (s1_q.epoch == s1_prev_next);

  assign s1_pilot_epochs_base = s1_hist.fresh ? '0 : s1_pilot_epochs;
  assign s1_pilot.sum = s1_hist.fresh ? PILOT_SUM_W'(s1_q.pilot_re) :
      s1_pilot_sum + PILOT_SUM_W'(s1_q.pilot_re);
  assign s1_pilot.epochs = s1_pilot_epochs_base + PILOT_EPOCHS_W'(s1_q.epochs);
  assign s1_pilot.complete = s1_pilot.epochs >= PILOT_EPOCHS_W'(PILOT_EPOCHS);
  assign s1_pilot.step_pending = !s1_hist.fresh && s1_step_pending;

  assign s1_twentieth_product = TWENTIETH_PRODUCT_W'(s1_q.epoch) * TWENTIETH_PRODUCT_W'(TWENTIETH);

  // Every record becomes the channel's previous one, stale ones included. A
  // stale record can only be followed by the first record of the next run.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_gen_q <= '0;
      prev_ok_q <= '0;
      prev_epoch_q <= '0;
      prev_re_q <= '0;
      prev_im_q <= '0;
    end else if (s1_valid_q) begin
      seen_gen_q[s1_channel] <= s1_q.gen;
      prev_ok_q[s1_channel] <= s1_q.epochs == ONE_EPOCH;
      prev_epoch_q[s1_channel] <= s1_q.epoch;
      prev_re_q[s1_channel] <= s1_q.prompt_re;
      prev_im_q[s1_channel] <= s1_q.prompt_im;
    end
  end

  //--------------------------------------------------------------------------
  // Stage 2, partial products of Re(P_E conj(P_E-1)) and the tag modulo 20.
  // The products are kept to 9 x 9 bits because a 17 x 17 product with its
  // final carry chain does not fit in a cycle behind the operand fan-out.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_rec_q <= s1_rec;
      s2_hist_q <= s1_hist;
      s2_pilot_q <= s1_pilot;
      s2_epoch_low_q <= s1_q.epoch[RESIDUE_W-1:0];
      s2_quotient_q <= s1_twentieth_product[TWENTIETH_SHIFT+:RESIDUE_W];
      s2_re_q <= s1_q.prompt_re;
      s2_im_q <= s1_q.prompt_im;
      s2_prev_re_q <= s1_prev_re;
      s2_prev_im_q <= s1_prev_im;
      s2_ambig_base_q <= s1_hist.fresh ? ambig_sum_t'(0) : s1_ambig_sum;
      s2_ambig_low_q <= resid_times_epochs(
          $signed({1'b0, s1_q.delay_resid[RESID_HALF_W-1:0]}), s1_q.epochs
      );
      s2_ambig_high_q <= resid_times_epochs(
          $signed(
              {s1_q.delay_resid[RESID_W-1], s1_q.delay_resid[RESID_W-1:RESID_HALF_W]}
          ),
          s1_q.epochs
      );
      s2_ambig_epochs_q <= (s1_hist.fresh ? '0 : s1_ambig_epochs) + AMBIG_EPOCHS_W'(s1_q.epochs);
    end
  end

  // The window sums r N_cur and the epochs
  assign s2_ambig.sum = s2_ambig_base_q + AMBIG_SUM_W'(s2_ambig_low_q) +
      (AMBIG_SUM_W'(s2_ambig_high_q) <<< RESID_HALF_W);
  assign s2_ambig.epochs = s2_ambig_epochs_q;
  assign s2_ambig.complete = s2_ambig_epochs_q >= AMBIG_EPOCHS_W'(ambig_epochs);
  assign s2_ambig.pass = 1'b0;

  assign s2_remainder = s2_epoch_low_q - s2_quotient_q * RESIDUE_W'(NH_LENGTH);

  // The record's tag counts the epoch after its last one, so its epoch E is the tag minus one
  assign s2_residue = (s2_remainder == '0) ? offset_t'(NH_LENGTH - 1) : s2_remainder - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_rec_q <= s2_rec_q;
      s3_hist_q <= s2_hist_q;
      s3_pilot_q <= s2_pilot_q;
      s3_residue_q <= s2_residue;
      s3_re_parts_q <= split_product(s2_re_q, s2_prev_re_q);
      s3_im_parts_q <= split_product(s2_im_q, s2_prev_im_q);
      s3_ambig_q <= s2_ambig;
    end
  end

  //--------------------------------------------------------------------------
  // Stage 3, transition bit, expected transitions and the window test

  // The window passes when |sum| is at most a quarter T_s per epoch
  assign s3_ambig_limit = ambig_sum_t'(s3_ambig_q.epochs) <<< AMBIG_QUARTER_SHIFT;

  always_comb begin
    s3_ambig = s3_ambig_q;
    s3_ambig.pass = (s3_ambig_q.sum <= s3_ambig_limit) && (s3_ambig_q.sum >= -s3_ambig_limit);
  end

  assign s3_dot = join_product(s3_re_parts_q) + join_product(s3_im_parts_q);

  // Offset o expects NH[(E + o) mod 20] xor NH[(E - 1 + o) mod 20] and skips
  // the pair when (E + o) mod 20 is 0, a possible data edge
  always_comb begin
    for (int unsigned k = 0; k < NH_LENGTH; k++) begin
      s3_transitions[k] = nh_code[k] ^ nh_code[(k+NH_LENGTH-1)%NH_LENGTH];
    end
  end

  // Rotation by the residue, as a 20-way select
  always_comb begin
    s3_expect = '0;
    s3_skip   = '0;
    for (int unsigned r = 0; r < NH_LENGTH; r++) begin
      if (s3_residue_q == offset_t'(r)) begin
        for (int unsigned o = 0; o < NH_LENGTH; o++) begin
          s3_expect[o] = s3_transitions[(r+o)%NH_LENGTH];
          s3_skip[o]   = ((r + o) % NH_LENGTH) == 0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_rec_q <= s3_rec_q;
      s4_hist_q <= s3_hist_q;
      s4_pilot_q <= s3_pilot_q;
      s4_flip_q <= s3_dot[DOT_W-1];
      s4_expect_q <= s3_expect;
      s4_skip_q <= s3_skip;
      s4_ambig_q <= s3_ambig;
      s4_scores_q <= s3_scores;
      s4_pairs_q <= s3_pairs;
    end
  end

  // Score history, read here to leave stage 4 for the first ranking levels
  assign s3_channel = s3_rec_q.channel;

  always_comb begin
    s3_scores = '0;
    s3_pairs  = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (s3_channel == CHAN_W'(c)) begin
        s3_scores = scores_q[c];
        s3_pairs  = pairs_q[c];
      end
    end
  end

  //--------------------------------------------------------------------------
  // Stage 4, offset scores and the first ranking levels

  always_comb begin
    for (int unsigned o = 0; o < NH_LENGTH; o++) begin
      s4_scores[o] = s4_scores_q[o] + score_t'(!s4_skip_q[o] && (s4_flip_q == s4_expect_q[o]));
    end
  end

  always_comb begin
    s4_rank = '0;
    for (int unsigned leaf = 0; leaf < RANK_LEAVES; leaf++) begin
      s4_rank[0][leaf].index = offset_t'(leaf);
      if (leaf < NH_LENGTH) begin
        s4_rank[0][leaf].best = s4_scores[leaf];
        s4_rank[0][leaf].best_floor = s4_scores[leaf] - score_t'(SYNC_MARGIN);
      end
    end
    for (int unsigned level = 1; level <= EARLY_LEVELS; level++) begin
      for (int unsigned node = 0; node < (RANK_LEAVES >> level); node++) begin
        s4_rank[level][node] = rank_merge(s4_rank[level-1][2*node], s4_rank[level-1][2*node+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid_q) begin
      s5_rec_q <= s4_rec_q;
      s5_hist_q <= s4_hist_q;
      s5_pilot_q <= s4_pilot_q;
      s5_scores_q <= s4_scores;
      s5_rank_q <= s4_rank[EARLY_LEVELS][EARLY_NODES-1:0];
      s5_pairs_q <= s4_pairs_q + 1'b1;
      s5_done_q <= s4_pairs_q == PAIRS_W'(SYNC_PAIRS - 1);
      s5_ambig_q <= s4_ambig_q;
    end
  end

  //--------------------------------------------------------------------------
  // Stage 5, best offset and runner-up

  always_comb begin
    s5_rank = '0;
    s5_rank[EARLY_LEVELS][EARLY_NODES-1:0] = s5_rank_q;
    for (int unsigned level = EARLY_LEVELS + 1; level <= RANK_LEVELS; level++) begin
      for (int unsigned node = 0; node < (RANK_LEAVES >> level); node++) begin
        s5_rank[level][node] = rank_merge(s5_rank[level-1][2*node], s5_rank[level-1][2*node+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid_q) begin
      s6_rec_q <= s5_rec_q;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        s6_select_q[c] <= s5_rec_q.channel == CHAN_W'(c);
      end
      s6_hist_q <= s5_hist_q;
      s6_pilot_q <= s5_pilot_q;
      s6_scores_q <= s5_scores_q;
      s6_pairs_q <= s5_pairs_q;
      s6_done_q <= s5_done_q;
      s6_pass_q <= (s5_rank[RANK_LEVELS][0].best >= score_t'(SYNC_MIN_SCORE)) &&
          (s5_rank[RANK_LEVELS][0].second <= s5_rank[RANK_LEVELS][0].best_floor);
      s6_offset_q <= s5_rank[RANK_LEVELS][0].index;
      s6_ambig_q <= s5_ambig_q;
    end
  end

  //--------------------------------------------------------------------------
  // Stage 6, update

  assign upd_valid = s6_valid_q;
  assign upd_rec = s6_rec_q;

  // The channel is decoded a stage early, because every per-channel select of
  // the update stage hangs on it
  assign upd_select = s6_select_q;
  assign s6_channel = s6_rec_q.channel;
  assign s6_write = s6_valid_q && upd_current;

  always_comb begin
    s6_reg_nh_valid  = 1'b0;
    s6_reg_sec_valid = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (s6_select_q[c]) begin
        s6_reg_nh_valid  = reg_nh_valid[c];
        s6_reg_sec_valid = reg_sec_valid[c];
      end
    end
  end

  // Bit sync counts pairs while the PLL is locked and no NH phase is valid or
  // pending, and a window of 100 counted pairs either finds the phase or restarts
  assign s6_sync_reset = s6_hist_q.fresh || s6_rec_q.nh_valid || s6_reg_nh_valid ||
      !mode_has_b1i_data(
      s6_rec_q.mode
  );
  assign s6_sync_count = !s6_sync_reset && upd_acts && s6_rec_q.pll_ok && s6_hist_q.pair_ok;
  assign upd_bit_sync = s6_write && s6_sync_count && s6_done_q && s6_pass_q;

  // Pilot polarity, from PLL_LOCK on once the secondary phase is in force
  assign s6_pilot_run = upd_acts && upd_locked && mode_has_b1c(
      s6_rec_q.mode
  ) && s6_rec_q.sec_valid && s6_reg_sec_valid && s6_rec_q.pll_ok && !upd_confirmed &&
      !s6_pilot_q.step_pending;
  assign s6_pilot_close = s6_pilot_run && s6_pilot_q.complete;
  assign s6_negative = s6_pilot_q.sum < 0;

  assign upd_step_b1c = s6_write && s6_pilot_close && s6_negative && upd_commit;
  assign upd_pilot_clear = s6_write && (!s6_rec_q.sec_valid || !s6_reg_sec_valid);
  assign upd_pilot_confirm = s6_write && !upd_pilot_clear &&
      (s6_pilot_q.step_pending || (s6_pilot_close && !s6_negative));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scores_q <= '0;
      pairs_q  <= '0;
    end else if (s6_write) begin
      if (s6_sync_reset || (s6_sync_count && s6_done_q)) begin
        scores_q[s6_channel] <= '0;
        pairs_q[s6_channel]  <= '0;
      end else if (s6_sync_count) begin
        scores_q[s6_channel] <= s6_scores_q;
        pairs_q[s6_channel]  <= s6_pairs_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pilot_sum_q <= '0;
      pilot_epochs_q <= '0;
      step_pending_q <= '0;
    end else if (s6_write) begin
      if (s6_pilot_run && !s6_pilot_q.complete) begin
        pilot_sum_q[s6_channel] <= s6_pilot_q.sum;
        pilot_epochs_q[s6_channel] <= s6_pilot_q.epochs;
      end else begin
        pilot_sum_q[s6_channel] <= '0;
        pilot_epochs_q[s6_channel] <= '0;
      end
      step_pending_q[s6_channel] <= upd_step_b1c;
    end
  end

  // Ambiguity window, open while records act in AMBIGUITY. Any other record
  // starts a new window, so one that passes or fails closes it.
  assign s6_ambig_run   = s6_write && upd_ambiguity;
  assign upd_ambig_pass = s6_ambig_run && s6_ambig_q.complete && s6_ambig_q.pass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ambig_sum_q <= '0;
      ambig_epochs_q <= '0;
    end else if (s6_write) begin
      if (s6_ambig_run && !s6_ambig_q.complete) begin
        ambig_sum_q[s6_channel] <= s6_ambig_q.sum;
        ambig_epochs_q[s6_channel] <= s6_ambig_q.epochs;
      end else begin
        ambig_sum_q[s6_channel] <= '0;
        ambig_epochs_q[s6_channel] <= '0;
      end
    end
  end

  // NH phase write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_wr_valid_q   <= 1'b0;
      phase_wr_channel_q <= '0;
      phase_wr_offset_q  <= '0;
    end else begin
      phase_wr_valid_q <= upd_bit_sync;
      if (upd_bit_sync) begin
        phase_wr_channel_q <= s6_channel;
        phase_wr_offset_q  <= s6_offset_q;
      end
    end
  end

  assign phase_wr_valid   = phase_wr_valid_q;
  assign phase_wr_channel = phase_wr_channel_q;
  assign phase_wr_offset  = phase_wr_offset_q;

endmodule

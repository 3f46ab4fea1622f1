// Integration pipeline of lnt_dump. Partial sums from the three engines enter
// one per cycle, round robin, and pass ten stages: generation check (A),
// epoch arithmetic (B, C), secondary-chip lookup and control update (D), then
// the back end in lnt_dump_sum (X, Y, Z, E, F, W). The sums live in a 1R1W
// RAM read in Z and written in W, so a channel enters only when none of its
// partial sums is in flight. The lookup stage is the only one that stalls, on a
// secondary-chip miss.
module lnt_dump_accum
  import lnt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lnt_psum_if.sink psum,

    // Channel generations, and the start of one channel
    input  logic  [NUM_CHANNELS-1:0][GEN_W-1:0] channel_gen,
    input  logic                                init_valid,
    input  logic  [      CHAN_W-1:0]            init_channel,
    input  mode_e                               init_mode,
    input  logic  [ SEC_ENTRY_W-1:0]            init_sec_entry,
    output logic                                init_accept,
    output logic                                init_done,

    // Registers and sequencer state
    input logic [  MAX_EPOCHS-1:0]                   nh_code,
    input logic [NUM_CHANNELS-1:0]                   reg_sec_valid,
    input logic [NUM_CHANNELS-1:0][SEC_OFFSET_W-1:0] reg_sec_offset,
    input logic [NUM_CHANNELS-1:0]                   single_epoch,

    // Completed integrations and symbols
    output logic intg_push,
    output intg_t intg_record,
    input logic intg_full,

    // Words of the closing partial sum, from lnt_nco
    output logic words_read,
    output logic [CHAN_W-1:0] words_channel,
    output logic words_parity,
    input force_t words,
    output logic sym_push,
    output sym_t sym_record,
    input logic sym_room,
    input chan_cfg_t [NUM_CHANNELS-1:0] chan_cfg,

    // Events
    output logic stale_drop,
    output logic queue_overflow,

    lnt_chip_req_if.source sec_port
);

  localparam int unsigned PROMPT_W = ACC_W + 1;
  localparam int unsigned WIDE_W = ACC_W + 2;
  localparam int unsigned Q10_W = 11;
  localparam int unsigned Q10_SHIFT = 19;
  localparam int unsigned POS_W = 5;
  localparam int unsigned SYM_COUNT_W = POS_W + 1;
  localparam int unsigned NH_SUM_W = 6;
  localparam int unsigned SEC_SUM_W = 12;
  localparam int unsigned SEC_PERIOD = 1800;
  localparam int unsigned SYM_B1I_LAST = 19;
  localparam int unsigned SYM_B1C_LAST = 9;
  localparam int unsigned RR_W = 2;
  localparam int unsigned CHANNEL_CODES = 2 ** CHAN_W;
  localparam int unsigned ENGINE_CODES = 2 ** RR_W;
  localparam int unsigned NH_POSITIONS = 2 ** POS_W;

  // Correlators of the FLL: early, prompt and late of the FLL prompt's code
  localparam int unsigned FLL_TERMS = 3;
  localparam int unsigned FLL_EARLY = 0;
  localparam int unsigned FLL_PROMPT = 1;
  localparam int unsigned FLL_LATE = 2;

  // 52429 / 2^19 is 1/10 to within 4e-7, so the quotient is exact below 18,000
  localparam logic [15:0] TENTH = 16'd52429;

  localparam logic [POS_W-1:0] TENTH_LAST = 5'd9;
  localparam logic [POS_W-1:0] TEN = 5'd10;
  localparam logic signed [PROMPT_W-1:0] PROMPT_ZERO = '0;

  typedef logic signed [PROMPT_W-1:0] prompt_t;
  typedef prompt_t [FLL_TERMS-1:0] fll_terms_t;
  typedef acc_t [NUM_CORRELATORS-1:0] acc_array_t;

  typedef struct packed {
    logic init;
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    logic half;
    logic last;
    logic underrun;
    wipe_t wipe;
    logic parity;
  } tag_t;


  // 3/8 of a BOC(6,1) sum, rounded down
  function automatic prompt_t boc_term(acc_t sum);
    logic signed [WIDE_W-1:0] triple;
    triple = (WIDE_W'(sum) <<< 1) + WIDE_W'(sum);
    return PROMPT_W'(triple >>> 3);
  endfunction


  //--------------------------------------------------------------------------
  // Stage registers

  logic a_valid;
  logic a_stale;
  logic a_lost;
  tag_t a_tag;
  acc_array_t a_sum_i;
  acc_array_t a_sum_q;

  logic b_valid;
  logic b_lost;
  tag_t b_tag;
  acc_array_t b_sum_i;
  acc_array_t b_sum_q;
  mode_e b_mode;
  logic [Q10_W-1:0] b_q10;
  prompt_t b_boc_re;
  prompt_t b_boc_im;

  logic c_valid;
  tag_t c_tag;
  acc_array_t c_sum_i;
  acc_array_t c_sum_q;
  mode_e c_mode;
  logic [Q10_W-1:0] c_q10;
  logic [Q10_W-1:0] c_q10_next;
  logic [POS_W-1:0] c_r10;
  logic [POS_W-1:0] c_r20;
  prompt_t c_pilot_re;
  prompt_t c_pilot_im;
  logic c_lost;

  logic d_valid;
  tag_t d_tag;
  acc_array_t d_sum_i;
  acc_array_t d_sum_q;
  mode_e d_mode;
  logic [POS_W-1:0] d_r10;
  logic [POS_W-1:0] d_nh_pos;
  logic [SEC_OFFSET_W-1:0] d_sec_index;
  logic d_ahead_need;
  logic [SEC_OFFSET_W-1:0] d_ahead_index;
  logic d_lost;
  logic d_choice;
  fll_terms_t d_h1_re;
  fll_terms_t d_h1_im;
  // Kept copies of h1 for the dot products, so each bit drives half the multipliers
  (* keep *) fll_terms_t d_h1_re_dot;
  (* keep *) fll_terms_t d_h1_im_dot;
  fll_terms_t d_h2_re;
  fll_terms_t d_h2_im;


  //--------------------------------------------------------------------------
  // Per-channel control, updated in the lookup stage

  mode_e [NUM_CHANNELS-1:0] mode_q;
  logic [NUM_CHANNELS-1:0][SEC_ENTRY_W-1:0] sec_entry_q;
  logic [NUM_CHANNELS-1:0] fresh_q;
  logic [NUM_CHANNELS-1:0] first_q;
  logic [NUM_CHANNELS-1:0] opening_q;
  logic [NUM_CHANNELS-1:0][SYM_COUNT_W-1:0] sym_count_q;
  logic [NUM_CHANNELS-1:0] h1_choice_q;
  fll_terms_t [NUM_CHANNELS-1:0] h1_re_q;
  fll_terms_t [NUM_CHANNELS-1:0] h1_im_q;

  // The same, selected for the channel in each stage
  logic [GEN_W-1:0] taken_gen;
  mode_e a_mode;
  logic c_reg_sec_valid;
  logic [SEC_OFFSET_W-1:0] c_reg_sec_offset;
  logic c_single_epoch;
  logic c_h1_choice;
  fll_terms_t c_h1_re;
  fll_terms_t c_h1_im;
  logic [SEC_ENTRY_W-1:0] d_sec_entry;
  logic [SYM_COUNT_W-1:0] d_sym_count;
  logic d_opening;
  logic d_fresh;
  logic d_first;

  //--------------------------------------------------------------------------
  // Entry

  logic stall;
  logic [CHANNEL_CODES-1:0] busy;
  logic [NUM_CHANNELS-1:0] back_busy;
  logic [ENGINE_CODES-1:0] candidate;
  logic [NUM_ENGINES-1:0] grant;
  logic [RR_W-1:0] rr_q;
  logic init_ok;
  logic take_psum;
  psum_t taken;

  // Busy channels, over every channel code so that the lookups stay in range
  always_comb begin
    busy = CHANNEL_CODES'(back_busy);
    if (a_valid) busy[a_tag.channel] = 1'b1;
    if (b_valid) busy[b_tag.channel] = 1'b1;
    if (c_valid) busy[c_tag.channel] = 1'b1;
    if (d_valid) busy[d_tag.channel] = 1'b1;
  end

  assign init_ok = init_valid && !busy[init_channel] && !stall;
  assign init_accept = init_ok;

  // Engine codes past the last engine are never candidates
  always_comb begin
    candidate = '0;
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      candidate[e] = rst_n && psum.valid[e] && !busy[psum.psum[e].channel] && sym_room && !stall &&
          !init_ok;
    end
  end

  // Round robin from the engine after the last one served
  always_comb begin
    logic [RR_W:0] engine;
    grant = '0;
    for (int unsigned k = 0; k < NUM_ENGINES; k++) begin
      engine = {1'b0, rr_q} + (RR_W + 1)'(k);
      if (engine >= (RR_W + 1)'(NUM_ENGINES)) begin
        engine = engine - (RR_W + 1)'(NUM_ENGINES);
      end
      if (candidate[engine[RR_W-1:0]] && (grant == '0)) begin
        grant[engine[RR_W-1:0]] = 1'b1;
      end
    end
  end

  assign psum.ready = grant;
  assign take_psum  = |grant;

  always_comb begin
    taken = psum.psum[0];
    for (int unsigned e = 1; e < NUM_ENGINES; e++) begin
      if (grant[e]) begin
        taken = psum.psum[e];
      end
    end
  end

  // Channel selects. Each compares against every channel, so that no read of
  // a 24-entry array can pass its end.
  always_comb begin
    taken_gen = '0;
    a_mode = MODE_OFF;
    c_reg_sec_valid = 1'b0;
    c_reg_sec_offset = '0;
    c_single_epoch = 1'b0;
    c_h1_choice = 1'b0;
    c_h1_re = '0;
    c_h1_im = '0;
    d_sec_entry = '0;
    d_sym_count = '0;
    d_opening = 1'b0;
    d_fresh = 1'b0;
    d_first = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (taken.channel == CHAN_W'(c)) begin
        taken_gen = channel_gen[c];
      end
      if (a_tag.channel == CHAN_W'(c)) begin
        a_mode = mode_q[c];
      end
      if (c_tag.channel == CHAN_W'(c)) begin
        c_reg_sec_valid = reg_sec_valid[c];
        c_reg_sec_offset = reg_sec_offset[c];
        c_single_epoch = single_epoch[c];
        c_h1_choice = h1_choice_q[c];
        c_h1_re = h1_re_q[c];
        c_h1_im = h1_im_q[c];
      end
      if (d_tag.channel == CHAN_W'(c)) begin
        d_sec_entry = sec_entry_q[c];
        d_sym_count = sym_count_q[c];
        d_opening = opening_q[c];
        d_fresh = fresh_q[c];
        d_first = first_q[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
        if (grant[e]) begin
          rr_q <= (e == NUM_ENGINES - 1) ? '0 : RR_W'(e + 1);
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Stage A: generation check, tenths of the epoch, BOC(6,1) terms of P_C

  logic [Q10_W-1:0] a_q10;

  // The fraction bits of the product are dropped, and the top bit is zero below 18,000
  /* verilator lint_off UNUSEDSIGNAL */
  logic [EPOCH_W+16-1:0] a_tenth_product;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else if (!stall) begin
      a_valid <= init_ok || take_psum;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      if (init_ok) begin
        a_tag   <= tag_t'{init: 1'b1, channel: init_channel, default: '0};
        a_stale <= 1'b0;
        a_lost  <= 1'b0;
      end else begin
        a_tag <= tag_t'{
            init: 1'b0,
            channel: taken.channel,
            gen: taken.gen,
            epoch: taken.epoch,
            half: taken.half,
            last: taken.last,
            underrun: taken.underrun,
            wipe: taken.wipe,
            parity: taken.parity
        };
        a_stale <= taken.gen != taken_gen;
        a_lost <= taken.lost;
      end
      a_sum_i <= taken.sum_i;
      a_sum_q <= taken.sum_q;
    end
  end

  assign stale_drop = !stall && a_valid && a_stale;

  assign a_tenth_product = {1'b0, a_tag.epoch} * TENTH;
  assign a_q10 = a_tenth_product[Q10_SHIFT+:Q10_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else if (!stall) begin
      b_valid <= a_valid && !a_stale;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      b_tag <= a_tag;
      b_lost <= a_lost;
      b_sum_i <= a_sum_i;
      b_sum_q <= a_sum_q;
      b_mode <= a_mode;
      b_q10 <= a_q10;
      b_boc_re <= boc_term(a_sum_i[CORR_BOC6_P]);
      b_boc_im <= boc_term(a_sum_q[CORR_BOC6_P]);
    end
  end

  //--------------------------------------------------------------------------
  // Stage B: epoch remainders, combined pilot prompt

  logic [POS_W-1:0] b_r10;

  // The remainder is below 10, so five bits of the difference are enough
  assign b_r10 = b_tag.epoch[POS_W-1:0] - {b_q10[POS_W-4:0], 3'b000} - {b_q10[POS_W-2:0], 1'b0};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else if (!stall) begin
      c_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      c_tag <= b_tag;
      c_sum_i <= b_sum_i;
      c_sum_q <= b_sum_q;
      c_mode <= b_mode;
      c_q10 <= b_q10;
      c_q10_next <= b_q10 + Q10_W'(b_r10 == TENTH_LAST);
      c_r10 <= b_r10;
      c_r20 <= b_q10[0] ? b_r10 + TEN : b_r10;
      c_pilot_re <= PROMPT_W'(b_sum_i[CORR_PILOT_P]) - b_boc_im;
      c_pilot_im <= PROMPT_W'(b_sum_q[CORR_PILOT_P]) + b_boc_re;
      c_lost <= b_lost;
    end
  end

  //--------------------------------------------------------------------------
  // Stage C: NH and secondary positions, FLL prompt

  logic [NH_SUM_W-1:0] c_nh_sum;
  logic [SEC_SUM_W-1:0] c_sec_sum;
  logic [SEC_SUM_W-1:0] c_ahead_sum;
  logic [SEC_OFFSET_W-1:0] c_ahead_offset;
  logic c_ahead_valid;
  logic c_choice;
  logic c_use_h1;

  assign c_nh_sum = NH_SUM_W'(c_r20) + NH_SUM_W'(c_tag.wipe.nh_offset);
  assign c_sec_sum = SEC_SUM_W'(c_q10) + SEC_SUM_W'(c_tag.wipe.sec_offset);

  // After the last partial sum the next epoch runs on the phase register
  assign c_ahead_offset = c_tag.last ? c_reg_sec_offset : c_tag.wipe.sec_offset;
  assign c_ahead_valid = c_tag.last ? c_reg_sec_valid : c_tag.wipe.sec_valid;
  assign c_ahead_sum = SEC_SUM_W'(c_q10_next) + SEC_SUM_W'(c_ahead_offset);

  // The FLL prompt is chosen for each epoch with its first half
  always_comb begin
    if (c_tag.half) begin
      c_choice = c_h1_choice;
    end else begin
      c_choice = (c_mode == MODE_B1C_PILOT) || (c_mode == MODE_B1C_DATA_PILOT) ||
          (((c_mode == MODE_B1I_BPSK_LIKE) || (c_mode == MODE_JOINT)) &&
          !c_single_epoch);
    end
  end

  // A lost-flagged second half has lost its first half, or an earlier one
  assign c_use_h1 = c_tag.half && !c_lost;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else if (!stall) begin
      d_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      d_tag <= c_tag;
      d_sum_i <= c_sum_i;
      d_sum_q <= c_sum_q;
      d_mode <= c_mode;
      d_r10 <= c_r10;
      d_nh_pos <= (c_nh_sum >= NH_SUM_W'(MAX_EPOCHS)) ?
          POS_W'(c_nh_sum - NH_SUM_W'(MAX_EPOCHS)) : POS_W'(c_nh_sum);
      d_sec_index <= (c_sec_sum >= SEC_SUM_W'(SEC_PERIOD)) ?
          SEC_OFFSET_W'(c_sec_sum - SEC_SUM_W'(SEC_PERIOD)) : SEC_OFFSET_W'(c_sec_sum);
      d_ahead_need <= c_ahead_valid && mode_has_b1c(c_mode);
      d_ahead_index <= (c_ahead_sum >= SEC_SUM_W'(SEC_PERIOD)) ?
          SEC_OFFSET_W'(c_ahead_sum - SEC_SUM_W'(SEC_PERIOD)) : SEC_OFFSET_W'(c_ahead_sum);
      d_lost <= c_lost;
      d_choice <= c_choice;
      for (int unsigned t = 0; t < FLL_TERMS; t++) begin
        d_h1_re[t] <= c_use_h1 ? c_h1_re[t] : PROMPT_ZERO;
        d_h1_im[t] <= c_use_h1 ? c_h1_im[t] : PROMPT_ZERO;
        d_h1_re_dot[t] <= c_use_h1 ? c_h1_re[t] : PROMPT_ZERO;
        d_h1_im_dot[t] <= c_use_h1 ? c_h1_im[t] : PROMPT_ZERO;
      end
      d_h2_re[FLL_EARLY] <= c_choice ? prompt_t'(c_sum_i[CORR_PILOT_E]) : prompt_t'(c_sum_i[CORR_B1I_E]);
      d_h2_im[FLL_EARLY] <= c_choice ? prompt_t'(c_sum_q[CORR_PILOT_E]) : prompt_t'(c_sum_q[CORR_B1I_E]);
      d_h2_re[FLL_PROMPT] <= c_choice ? c_pilot_re : prompt_t'(c_sum_i[CORR_B1I_P]);
      d_h2_im[FLL_PROMPT] <= c_choice ? c_pilot_im : prompt_t'(c_sum_q[CORR_B1I_P]);
      d_h2_re[FLL_LATE] <= c_choice ? prompt_t'(c_sum_i[CORR_PILOT_L]) : prompt_t'(c_sum_i[CORR_B1I_L]);
      d_h2_im[FLL_LATE] <= c_choice ? prompt_t'(c_sum_q[CORR_PILOT_L]) : prompt_t'(c_sum_q[CORR_B1I_L]);
    end
  end

  //--------------------------------------------------------------------------
  // Stage D: secondary chip, control update, symbol bookkeeping

  logic d_init;
  logic [CHAN_W-1:0] d_channel;
  logic d_sec_need;
  logic sec_hit;
  logic sec_chip;
  logic sec_idle;
  logic d_advance;
  logic d_nh_negate;
  logic d_sec_negate;
  logic [NH_POSITIONS-1:0] nh_code_all;

  logic d_sym_b1i;
  logic d_sym_b1c;
  logic d_sym_active;
  logic [POS_W-1:0] d_sym_pos;
  logic [POS_W-1:0] d_sym_last_pos;
  logic [SYM_COUNT_W-1:0] d_sym_count_next;
  logic d_sym_start;
  logic d_sym_continue;
  logic d_sym_done;

  assign d_init = d_tag.init;
  assign d_channel = d_tag.channel;
  assign d_sec_need = !d_init && mode_has_b1c(d_mode) && d_tag.wipe.sec_valid;

  assign stall = d_valid && (d_init ? !sec_idle : (d_sec_need && !sec_hit));
  assign d_advance = d_valid && !stall;

  lnt_dump_sec u_sec (
      .clk           (clk),
      .rst_n         (rst_n),
      .lookup_valid  (d_valid && !d_init),
      .lookup_channel(d_channel),
      .lookup_entry  (d_sec_entry),
      .lookup_need   (d_sec_need),
      .lookup_index  (d_sec_index),
      .lookup_advance(d_advance),
      .lookup_hit    (sec_hit),
      .lookup_chip   (sec_chip),
      .ahead_need    (d_ahead_need),
      .ahead_index   (d_ahead_index),
      .clear         (d_advance && d_init),
      .clear_channel (d_channel),
      .idle          (sec_idle),
      .sec_port      (sec_port)
  );

  // NH chips over every position code, so the read stays in range
  assign nh_code_all = NH_POSITIONS'(nh_code);
  assign d_nh_negate = mode_has_b1i_data(d_mode) && d_tag.wipe.nh_valid && nh_code_all[d_nh_pos];
  assign d_sec_negate = d_sec_need && sec_chip;

  // Symbols: B1I bits after NH sync, or B1C data symbols in mode 4
  assign d_sym_b1i = mode_has_b1i_data(d_mode) && d_tag.wipe.nh_valid;
  assign d_sym_b1c = d_mode == MODE_B1C_DATA_PILOT;
  assign d_sym_active = d_sym_b1i || d_sym_b1c;
  assign d_sym_pos = d_sym_b1c ? d_r10 : d_nh_pos;
  assign d_sym_last_pos = d_sym_b1c ? POS_W'(SYM_B1C_LAST) : POS_W'(SYM_B1I_LAST);
  // The partial sum that holds the start sample never opens a symbol, even on
  // a symbol edge, because the start cuts into its first tick.
  assign d_sym_start = d_sym_active && (d_sym_pos == '0) && !d_tag.half && !d_opening;

  // A symbol goes on only while its half-epochs come in order, so a lost
  // partial sum or an NH offset moved at a dump abandons it
  assign d_sym_continue = d_sym_active && (d_sym_count != '0) &&
      ({d_sym_pos, d_tag.half} == d_sym_count);
  assign d_sym_done = d_sym_continue && d_tag.half && (d_sym_pos == d_sym_last_pos);

  always_comb begin
    if (d_sym_start) begin
      d_sym_count_next = SYM_COUNT_W'(1);
    end else if (d_sym_continue && !d_sym_done) begin
      d_sym_count_next = d_sym_count + 1'b1;
    end else begin
      d_sym_count_next = '0;
    end
  end


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q <= '{default: MODE_OFF};
      sec_entry_q <= '0;
      fresh_q <= '0;
      first_q <= '0;
      opening_q <= '0;
      sym_count_q <= '0;
      h1_choice_q <= '0;
    end else begin
      if (init_ok) begin
        mode_q[init_channel] <= init_mode;
        sec_entry_q[init_channel] <= init_sec_entry;
      end
      if (d_advance) begin
        if (d_init) begin
          fresh_q[d_channel] <= 1'b1;
          first_q[d_channel] <= 1'b1;
          opening_q[d_channel] <= 1'b1;
          sym_count_q[d_channel] <= '0;
          h1_choice_q[d_channel] <= 1'b0;
        end else begin
          fresh_q[d_channel] <= d_tag.last;
          first_q[d_channel] <= d_first && !d_tag.last;
          opening_q[d_channel] <= 1'b0;
          sym_count_q[d_channel] <= d_sym_count_next;
          if (!d_tag.half) begin
            h1_choice_q[d_channel] <= d_choice;
          end
        end
      end
    end
  end

  // First-half prompts wait here for the second half of their epoch. A start
  // clears them, so an epoch cut by the start pairs its second half with zero.
  always_ff @(posedge clk) begin
    if (d_advance && d_init) begin
      h1_re_q[d_channel] <= '0;
      h1_im_q[d_channel] <= '0;
    end else if (d_advance && !d_tag.half) begin
      h1_re_q[d_channel] <= d_h2_re;
      h1_im_q[d_channel] <= d_h2_im;
    end
  end

  //--------------------------------------------------------------------------
  // Back end

  lnt_dump_sum #(
      .PROMPT_W (PROMPT_W),
      .FLL_TERMS(FLL_TERMS)
  ) u_sum (
      .clk           (clk),
      .rst_n         (rst_n),
      .op_valid      (d_advance),
      .op_init       (d_init),
      .op_channel    (d_channel),
      .op_gen        (d_tag.gen),
      .op_mode       (d_mode),
      .op_epoch      (d_tag.epoch),
      .op_last       (d_tag.last),
      .op_underrun   (d_tag.underrun),
      .op_wipe       (d_tag.wipe),
      .op_parity     (d_tag.parity),
      .op_lost       (d_lost),
      .op_fresh      (d_fresh),
      .op_first      (d_first),
      .op_fll_product(d_tag.half),
      .op_sym_kind   (d_sym_b1c),
      .op_sym_load   (d_sym_start),
      .op_sym_done   (d_sym_done),
      .op_sum_i      (d_sum_i),
      .op_sum_q      (d_sum_q),
      .op_nh_negate  (d_nh_negate),
      .op_sec_negate (d_sec_negate),
      .op_h1_re      (d_h1_re),
      .op_h1_im      (d_h1_im),
      .op_h1_re_dot  (d_h1_re_dot),
      .op_h1_im_dot  (d_h1_im_dot),
      .op_h2_re      (d_h2_re),
      .op_h2_im      (d_h2_im),
      .busy          (back_busy),
      .init_done     (init_done),
      .intg_push     (intg_push),
      .intg_record   (intg_record),
      .intg_full     (intg_full),
      .queue_overflow(queue_overflow),
      .words_read    (words_read),
      .words_channel (words_channel),
      .words_parity  (words_parity),
      .words         (words),
      .sym_push      (sym_push),
      .sym_record    (sym_record),
      .chan_cfg      (chan_cfg)
  );

endmodule

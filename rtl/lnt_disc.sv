// Discriminator unit. Each integration from lnt_dump gives one record with the
// PLL, FLL, one-epoch FLL, DLL and subcarrier errors, C/N0 and the two lock metrics. A record
// starts only in phase 0 of a 16-cycle period and then uses the shared CORDIC,
// the power unit and the smoothing chain at fixed offsets, so records one or
// more periods apart never meet on a shared unit. Results collect in one of
// eight slots and leave in the order the integrations came in. An integration
// of a channel that still has a record here or in lnt_chan_seq waits at the
// input, so the per-channel state sees one record of a channel at a time.
module lnt_disc
  import lnt_pkg::*;
  import lnt_disc_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    lnt_intg_if.sink   intg,
    lnt_disc_if.source disc,
    lnt_seqctl_if.sink seqctl,
    lnt_reg_if.slave   reg_bus
);

  localparam int unsigned FRONT_LAST = (AT_FLL_LONG > AT_PROMPT_PILOT) ? AT_FLL_LONG : AT_PROMPT_PILOT;
  localparam int unsigned RATIO_W = $bits(ratio_t);
  localparam int unsigned METRIC_SHIFT = RATIO_W - METRIC_W;
  localparam int unsigned DLL_W = WORK_W + 1;

  localparam logic signed [METRIC_W-1:0] METRIC_MAX = {1'b0, {(METRIC_W - 1) {1'b1}}};

  if (issues_collide()) begin : g_schedule_check
    $error("lnt_disc: two CORDIC issues share an offset modulo the period");
  end

  if (AT_DONE + 2 > NUM_DISC_SLOTS * PERIOD) begin : g_slot_check
    $error("lnt_disc: too few slots to start a record every period");
  end

  // Results of a record, one flag each
  typedef enum logic [2:0] {
    DONE_B1I = 3'd0,
    DONE_FLL = 3'd1,
    DONE_PILOT = 3'd2,
    DONE_DLL = 3'd3,
    DONE_PLL_METRIC = 3'd4,
    DONE_SC_METRIC = 3'd5,
    DONE_CN0 = 3'd6,
    DONE_FLL_LONG = 3'd7
  } done_e;

  localparam int unsigned NUM_DONE = 8;

  // Fields taken with the integration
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
    logic pref_pilot;
    logic pll_four_quadrant;
    intg_sum_t prompt_i_re;
    intg_sum_t prompt_i_im;
    intg_sum_t prompt_c_re;
    intg_sum_t prompt_c_im;
  } context_t;

  typedef struct packed {
    angle_t e_pll;
    angle_t e_fll;
    angle_t e_fll_long;
    ratio_t dll;
    angle_t e_sc_coherent;
    angle_t e_sc_noncoherent;
    logic [CN0_W-1:0] cn0;
    logic signed [METRIC_W-1:0] pll_metric;
    logic signed [METRIC_W-1:0] sc_metric;
  } result_t;

  function automatic operand_t widen(intg_sum_t value);
    return OPERAND_W'(value);
  endfunction

  function automatic logic [SPAN_W-1:0] magnitude_bits(intg_sum_t value);
    operand_t wide;
    wide = widen(value);
    return unsigned'(wide[SPAN_W-1:0]) ^ {SPAN_W{wide < 0}};
  endfunction

  // Ratio rounded to 1/32768
  function automatic logic signed [METRIC_W-1:0] metric(ratio_t ratio);
    logic signed [ RATIO_W:0] rounded;
    logic signed [METRIC_W:0] scaled;
    rounded = (RATIO_W + 1)'(ratio) + (RATIO_W + 1)'(1 << (METRIC_SHIFT - 1));
    scaled  = (METRIC_W + 1)'(rounded >>> METRIC_SHIFT);
    return (scaled > (METRIC_W + 1)'(METRIC_MAX)) ? METRIC_MAX : METRIC_W'(scaled);
  endfunction

  // Registers
  logic signed [SCALE_W-1:0] cn0_scale;
  logic [SMOOTH_SHIFT_W-1:0] lock_shift;

  // Start and slots
  logic [PERIOD_W-1:0] phase_q;
  logic [NUM_DISC_SLOTS-1:0] busy_q;
  logic [DISC_SLOT_W-1:0] head_q;
  logic [DISC_SLOT_W-1:0] tail_q;
  logic start;
  logic held;
  logic take;
  logic give;
  logic start_pilot;

  // Front end
  logic [FRONT_LAST:0] front_q;
  logic [DISC_SLOT_W-1:0] front_slot_q;
  logic front_pilot_q;
  logic front_four_quadrant_q;
  logic front_dll_pilot_q;
  logic signed [PROMPT_W:0] triple_re_q;
  logic signed [PROMPT_W:0] triple_im_q;
  prompt_t pilot_re_q;
  prompt_t pilot_im_q;
  intg_t record;
  intg_sum_t early_re;
  intg_sum_t early_im;
  intg_sum_t late_re;
  intg_sum_t late_im;
  logic [(1 << CHAN_W)-1:0] single_epoch;
  logic [(1 << CHAN_W)-1:0] pilot_confirmed;
  logic [(1 << CHAN_W)-1:0] seq_busy;
  logic [(1 << CHAN_W)-1:0] inside_q;
  fll_terms_t fll_b1i_re;
  fll_terms_t fll_b1i_im;
  fll_terms_t fll_pilot_re;
  fll_terms_t fll_pilot_im;
  logic signed [FLL_W-1:0] fll_long_re;
  logic signed [FLL_W-1:0] fll_long_im;

  // Shared units
  logic cordic_valid;
  logic cordic_linear;
  cordic_id_t cordic_id;
  operand_t cordic_x;
  operand_t cordic_y;
  logic [SPAN_W-1:0] cordic_hint;
  logic result_valid;
  cordic_id_t result_id;
  angle_t result_angle;
  angle_t result_half_angle;
  ratio_t result_ratio;
  work_t result_magnitude;

  prompt_t power_re;
  prompt_t power_im;
  operand_t power_sum;
  operand_t power_diff;

  logic pll_metric_valid;
  logic [DISC_SLOT_W-1:0] pll_metric_slot;
  operand_t pll_metric_num;
  operand_t pll_metric_den;
  logic sc_metric_valid;
  logic [DISC_SLOT_W-1:0] sc_metric_slot;
  operand_t sc_metric_num;
  operand_t sc_metric_den;
  logic cn0_valid;
  logic [DISC_SLOT_W-1:0] cn0_slot;
  logic [CN0_W-1:0] cn0;

  // DLL ratio from the two magnitudes
  work_t early_magnitude_q;
  logic [DLL_WAIT-1:0] dll_wait_q;
  logic dll_issue_q;
  logic [DISC_SLOT_W-1:0] dll_slot_q;
  logic signed [DLL_W-1:0] dll_num_q;
  logic signed [DLL_W-1:0] dll_den_q;

  // Slots
  context_t context_q[NUM_DISC_SLOTS];
  result_t result_q[NUM_DISC_SLOTS];
  angle_t b1i_angle_q[NUM_DISC_SLOTS];
  logic pilot_valid_q;
  logic [DISC_SLOT_W-1:0] pilot_slot_q;
  angle_t pilot_angle_q;
  angle_t pilot_b1i_q;
  logic [NUM_DISC_SLOTS-1:0][NUM_DONE-1:0] done_q;
  logic [DISC_SLOT_W-1:0] slot;
  context_t head_context;
  result_t head_result;

  lnt_disc_regs u_regs (
      .clk       (clk_core),
      .rst_n     (rst_core_n),
      .reg_bus   (reg_bus),
      .cn0_scale (cn0_scale),
      .lock_shift(lock_shift)
  );

  // Start in phase 0 with a free slot. The integration is read in place
  // until it is taken, since the source holds it while valid.
  assign record = intg.intg;
  assign start = (phase_q == '0) && intg.valid && !busy_q[tail_q] && !held;
  assign take = front_q[AT_TAKE];
  assign give = disc.valid && disc.ready;
  assign intg.ready = take;

  // Levels padded to every channel number, the missing ones read as 0
  assign single_epoch = (1 << CHAN_W)'(seqctl.single_epoch);
  assign pilot_confirmed = (1 << CHAN_W)'(seqctl.pilot_confirmed);
  assign seq_busy = (1 << CHAN_W)'(disc.seq_busy);

  // Same-channel interlock. A channel is inside from its start to its give
  // here, and then in lnt_chan_seq until its loop request leaves. Both flags
  // change on the give edge, so the channel is never seen free in between.
  assign held = inside_q[record.channel] || seq_busy[record.channel];

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      inside_q <= '0;
    end else begin
      if (give) begin
        inside_q[head_context.channel] <= 1'b0;
      end
      if (start) begin
        inside_q[record.channel] <= 1'b1;
      end
    end
  end

  // Prompt of the PLL: the B1I prompt in mode 1 and during HANDOFF and
  // PULL_IN of modes 2 and 5, the combined pilot prompt otherwise
  always_comb begin
    case (record.mode)
      MODE_B1C_PILOT, MODE_B1C_DATA_PILOT: start_pilot = 1'b1;
      MODE_B1I_BPSK_LIKE, MODE_JOINT: start_pilot = !single_epoch[record.channel];
      default: start_pilot = 1'b0;
    endcase
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      phase_q <= '0;
    end else if (phase_q == PERIOD_W'(PERIOD - 1)) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      busy_q  <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      front_q <= '0;
    end else begin
      front_q <= {front_q[FRONT_LAST-1:0], start};
      if (start) begin
        busy_q[tail_q] <= 1'b1;
        tail_q <= tail_q + 1'b1;
      end
      if (give) begin
        busy_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
    end
  end

  // The sequencer levels are sampled as the record starts
  always_ff @(posedge clk_core) begin
    if (start) begin
      front_slot_q <= tail_q;
      front_pilot_q <= start_pilot;
      front_four_quadrant_q <= start_pilot && pilot_confirmed[record.channel];
      front_dll_pilot_q <= (record.mode == MODE_B1C_PILOT) || (record.mode == MODE_B1C_DATA_PILOT);
    end
  end

  // Combined pilot prompt, P_pilot + j (3/8) P_boc6
  always_ff @(posedge clk_core) begin
    if (front_q[0]) begin
      triple_re_q <= (PROMPT_W + 1)'(record.sum_i[CORR_BOC6_P]) +
          ((PROMPT_W + 1)'(record.sum_i[CORR_BOC6_P]) <<< 1);
      triple_im_q <= (PROMPT_W + 1)'(record.sum_q[CORR_BOC6_P]) +
          ((PROMPT_W + 1)'(record.sum_q[CORR_BOC6_P]) <<< 1);
    end
    if (front_q[1]) begin
      pilot_re_q <= PROMPT_W'(record.sum_i[CORR_PILOT_P]) - PROMPT_W'(triple_im_q >>> 3);
      pilot_im_q <= PROMPT_W'(record.sum_q[CORR_PILOT_P]) + PROMPT_W'(triple_re_q >>> 3);
    end
  end

  // Record fields, kept until the record leaves
  always_ff @(posedge clk_core) begin
    if (take) begin
      context_q[front_slot_q] <= context_t'{
          channel: record.channel,
          gen: record.gen,
          epoch: record.epoch,
          epochs: record.epochs,
          mode: record.mode,
          first: record.first,
          underrun: record.underrun,
          lost: record.lost,
          wipe: record.wipe,
          in_force: record.in_force,
          pref_pilot: front_pilot_q,
          pll_four_quadrant: front_four_quadrant_q,
          prompt_i_re: record.sum_i[CORR_B1I_P],
          prompt_i_im: record.sum_q[CORR_B1I_P],
          prompt_c_re: intg_sum_t'(pilot_re_q),
          prompt_c_im: intg_sum_t'(pilot_im_q)
      };
    end
  end

  // One-epoch FLL vector. The sums that reach it are one epoch long, so
  // their low FLL_SUM_W bits are exact.
  always_comb begin
    fll_b1i_re[FLL_EARLY] = fll_sum_t'(record.sum_i[CORR_B1I_E]);
    fll_b1i_im[FLL_EARLY] = fll_sum_t'(record.sum_q[CORR_B1I_E]);
    fll_b1i_re[FLL_PROMPT] = fll_sum_t'(record.sum_i[CORR_B1I_P]);
    fll_b1i_im[FLL_PROMPT] = fll_sum_t'(record.sum_q[CORR_B1I_P]);
    fll_b1i_re[FLL_LATE] = fll_sum_t'(record.sum_i[CORR_B1I_L]);
    fll_b1i_im[FLL_LATE] = fll_sum_t'(record.sum_q[CORR_B1I_L]);
    fll_pilot_re[FLL_EARLY] = fll_sum_t'(record.sum_i[CORR_PILOT_E]);
    fll_pilot_im[FLL_EARLY] = fll_sum_t'(record.sum_q[CORR_PILOT_E]);
    fll_pilot_re[FLL_PROMPT] = fll_sum_t'(pilot_re_q);
    fll_pilot_im[FLL_PROMPT] = fll_sum_t'(pilot_im_q);
    fll_pilot_re[FLL_LATE] = fll_sum_t'(record.sum_i[CORR_PILOT_L]);
    fll_pilot_im[FLL_LATE] = fll_sum_t'(record.sum_q[CORR_PILOT_L]);
  end

  lnt_disc_fll u_fll_long (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .start      (start),
      .start_pilot(start_pilot),
      .channel    (record.channel),
      .gen        (record.gen),
      .epoch      (record.epoch),
      .epochs     (record.epochs),
      .first      (record.first),
      .b1i_re     (fll_b1i_re),
      .b1i_im     (fll_b1i_im),
      .pilot_re   (fll_pilot_re),
      .pilot_im   (fll_pilot_im),
      .s_re       (fll_long_re),
      .s_im       (fll_long_im)
  );

  // CORDIC issues
  assign early_re = front_dll_pilot_q ? record.sum_i[CORR_PILOT_E] : record.sum_i[CORR_B1I_E];
  assign early_im = front_dll_pilot_q ? record.sum_q[CORR_PILOT_E] : record.sum_q[CORR_B1I_E];
  assign late_re  = front_dll_pilot_q ? record.sum_i[CORR_PILOT_L] : record.sum_i[CORR_B1I_L];
  assign late_im  = front_dll_pilot_q ? record.sum_q[CORR_PILOT_L] : record.sum_q[CORR_B1I_L];

  always_comb begin
    cordic_valid = 1'b0;
    cordic_linear = 1'b0;
    cordic_id = cordic_id_t'{op: OP_PROMPT_B1I, slot: front_slot_q};
    cordic_x = '0;
    cordic_y = '0;
    cordic_hint = '0;
    if (front_q[AT_PROMPT_B1I]) begin
      cordic_valid = 1'b1;
      cordic_x = widen(record.sum_i[CORR_B1I_P]);
      cordic_y = widen(record.sum_q[CORR_B1I_P]);
    end
    // Early and late share one scale, so each carries the other as a hint
    if (front_q[AT_EARLY]) begin
      cordic_valid = 1'b1;
      cordic_id.op = OP_EARLY;
      cordic_x = widen(early_re);
      cordic_y = widen(early_im);
      cordic_hint = magnitude_bits(late_re) | magnitude_bits(late_im);
    end
    if (front_q[AT_LATE]) begin
      cordic_valid = 1'b1;
      cordic_id.op = OP_LATE;
      cordic_x = widen(late_re);
      cordic_y = widen(late_im);
      cordic_hint = magnitude_bits(early_re) | magnitude_bits(early_im);
    end
    if (front_q[AT_FLL]) begin
      cordic_valid = 1'b1;
      cordic_id.op = OP_FLL;
      cordic_x = OPERAND_W'(record.fll_dot);
      cordic_y = OPERAND_W'(record.fll_cross);
    end
    if (front_q[AT_PROMPT_PILOT]) begin
      cordic_valid = 1'b1;
      cordic_id.op = OP_PROMPT_PILOT;
      cordic_x = OPERAND_W'(pilot_re_q);
      cordic_y = OPERAND_W'(pilot_im_q);
    end
    if (front_q[AT_FLL_LONG]) begin
      cordic_valid = 1'b1;
      cordic_id.op = OP_FLL_LONG;
      cordic_x = OPERAND_W'(fll_long_re);
      cordic_y = OPERAND_W'(fll_long_im);
    end
    if (dll_issue_q) begin
      cordic_valid = 1'b1;
      cordic_linear = 1'b1;
      cordic_id = cordic_id_t'{op: OP_DLL, slot: dll_slot_q};
      cordic_x = OPERAND_W'(dll_den_q);
      cordic_y = OPERAND_W'(dll_num_q);
    end
    if (pll_metric_valid) begin
      cordic_valid = 1'b1;
      cordic_linear = 1'b1;
      cordic_id = cordic_id_t'{op: OP_PLL_METRIC, slot: pll_metric_slot};
      cordic_x = pll_metric_den;
      cordic_y = pll_metric_num;
    end
    if (sc_metric_valid) begin
      cordic_valid = 1'b1;
      cordic_linear = 1'b1;
      cordic_id = cordic_id_t'{op: OP_SC_METRIC, slot: sc_metric_slot};
      cordic_x = sc_metric_den;
      cordic_y = sc_metric_num;
    end
  end

  lnt_disc_cordic u_cordic (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
      .in_valid      (cordic_valid),
      .in_linear     (cordic_linear),
      .in_id         (cordic_id),
      .in_x          (cordic_x),
      .in_y          (cordic_y),
      .in_hint       (cordic_hint),
      .out_valid     (result_valid),
      .out_id        (result_id),
      .out_angle     (result_angle),
      .out_half_angle(result_half_angle),
      .out_ratio     (result_ratio),
      .out_magnitude (result_magnitude)
  );

  // Power issues, at fixed offsets the smoothing chain knows
  always_comb begin
    power_re = '0;
    power_im = '0;
    if (front_q[AT_POWER_B1I]) begin
      power_re = PROMPT_W'(record.sum_i[CORR_B1I_P]);
      power_im = PROMPT_W'(record.sum_q[CORR_B1I_P]);
    end
    if (front_q[AT_POWER_NOISE]) begin
      power_re = PROMPT_W'(record.sum_i[CORR_NOISE]);
      power_im = PROMPT_W'(record.sum_q[CORR_NOISE]);
    end
    if (front_q[AT_POWER_PILOT]) begin
      power_re = pilot_re_q;
      power_im = pilot_im_q;
    end
  end

  lnt_disc_power u_power (
      .clk     (clk_core),
      .in_re   (power_re),
      .in_im   (power_im),
      .out_sum (power_sum),
      .out_diff(power_diff)
  );

  lnt_disc_lock u_lock (
      .clk             (clk_core),
      .rst_n           (rst_core_n),
      .rec_valid       (front_q[0]),
      .rec_slot        (front_slot_q),
      .rec_channel     (record.channel),
      .rec_first       (record.first),
      .rec_pilot       (front_pilot_q),
      .rec_epochs      (record.epochs),
      .rec_shift       (lock_shift),
      .rec_scale       (cn0_scale),
      .power_sum       (power_sum),
      .power_diff      (power_diff),
      .pll_metric_valid(pll_metric_valid),
      .pll_metric_slot (pll_metric_slot),
      .pll_metric_num  (pll_metric_num),
      .pll_metric_den  (pll_metric_den),
      .sc_metric_valid (sc_metric_valid),
      .sc_metric_slot  (sc_metric_slot),
      .sc_metric_num   (sc_metric_num),
      .sc_metric_den   (sc_metric_den),
      .cn0_valid       (cn0_valid),
      .cn0_slot        (cn0_slot),
      .cn0             (cn0)
  );

  // DLL operands once both magnitudes are out, issued DLL_WAIT cycles later.
  // The operands hold until the next late magnitude, a period on.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      dll_wait_q  <= '0;
      dll_issue_q <= 1'b0;
    end else begin
      dll_wait_q  <= {dll_wait_q[DLL_WAIT-2:0], result_valid && (result_id.op == OP_LATE)};
      dll_issue_q <= dll_wait_q[DLL_WAIT-1];
    end
  end

  always_ff @(posedge clk_core) begin
    if (result_valid && (result_id.op == OP_EARLY)) begin
      early_magnitude_q <= result_magnitude;
    end
    if (result_valid && (result_id.op == OP_LATE)) begin
      dll_slot_q <= result_id.slot;
      dll_num_q  <= DLL_W'(early_magnitude_q) - DLL_W'(result_magnitude);
      dll_den_q  <= DLL_W'(early_magnitude_q) + DLL_W'(result_magnitude);
    end
  end

  // Results
  assign slot = result_id.slot;

  always_ff @(posedge clk_core) begin
    if (result_valid) begin
      case (result_id.op)
        OP_PROMPT_B1I: begin
          b1i_angle_q[slot] <= result_angle;
          result_q[slot].e_sc_coherent <= result_half_angle;
          if (!context_q[slot].pref_pilot) begin
            result_q[slot].e_pll <= result_half_angle;
          end
        end
        OP_FLL: begin
          result_q[slot].e_fll <= result_angle;
        end
        // Phase advance over an epoch, halved to a half-epoch
        OP_FLL_LONG: begin
          result_q[slot].e_fll_long <= result_half_angle >>> 1;
        end
        OP_PROMPT_PILOT: begin
          if (context_q[slot].pref_pilot) begin
            result_q[slot].e_pll <= context_q[slot].pll_four_quadrant ?
                result_angle : result_half_angle;
          end
        end
        OP_DLL: begin
          result_q[slot].dll <= result_ratio;
        end
        OP_PLL_METRIC: begin
          result_q[slot].pll_metric <= metric(result_ratio);
        end
        OP_SC_METRIC: begin
          result_q[slot].sc_metric <= metric(result_ratio);
        end
        default: begin
        end
      endcase
    end
    // w(x) keeps bits 30:0 of the angle difference, sign-extended
    if (pilot_valid_q) begin
      result_q[pilot_slot_q].e_sc_noncoherent <=
          angle_t'(signed'(31'(pilot_b1i_q - pilot_angle_q)));
    end
    if (cn0_valid) begin
      result_q[cn0_slot].cn0 <= cn0;
    end
  end

  // The slot's B1I angle is selected a cycle before the subtract, because
  // the select and a 31-bit subtract do not fit in the result cycle. The
  // pilot's done flag follows the write, so no record leaves without it.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      pilot_valid_q <= 1'b0;
    end else begin
      pilot_valid_q <= result_valid && (result_id.op == OP_PROMPT_PILOT);
    end
  end

  always_ff @(posedge clk_core) begin
    if (result_valid && (result_id.op == OP_PROMPT_PILOT)) begin
      pilot_slot_q  <= slot;
      pilot_angle_q <= result_angle;
      pilot_b1i_q   <= b1i_angle_q[slot];
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      done_q <= '0;
    end else begin
      if (start) begin
        done_q[tail_q] <= '0;
      end
      if (result_valid) begin
        case (result_id.op)
          OP_PROMPT_B1I: done_q[slot][DONE_B1I] <= 1'b1;
          OP_FLL: done_q[slot][DONE_FLL] <= 1'b1;
          OP_FLL_LONG: done_q[slot][DONE_FLL_LONG] <= 1'b1;
          OP_DLL: done_q[slot][DONE_DLL] <= 1'b1;
          OP_PLL_METRIC: done_q[slot][DONE_PLL_METRIC] <= 1'b1;
          OP_SC_METRIC: done_q[slot][DONE_SC_METRIC] <= 1'b1;
          default: begin
          end
        endcase
      end
      if (pilot_valid_q) begin
        done_q[pilot_slot_q][DONE_PILOT] <= 1'b1;
      end
      if (cn0_valid) begin
        done_q[cn0_slot][DONE_CN0] <= 1'b1;
      end
    end
  end

  // Output in start order
  assign head_context = context_q[head_q];
  assign head_result = result_q[head_q];

  assign disc.valid = busy_q[head_q] && (&done_q[head_q]);
  assign disc.disc = disc_t'{
          channel: head_context.channel,
          gen: head_context.gen,
          epoch: head_context.epoch,
          epochs: head_context.epochs,
          mode: head_context.mode,
          first: head_context.first,
          underrun: head_context.underrun,
          lost: head_context.lost,
          wipe: head_context.wipe,
          in_force: head_context.in_force,
          pref_pilot: head_context.pref_pilot,
          pll_four_quadrant: head_context.pll_four_quadrant,
          e_pll: head_result.e_pll,
          e_fll: head_result.e_fll,
          e_fll_long: head_result.e_fll_long,
          dll: head_result.dll,
          e_sc_coherent: head_result.e_sc_coherent,
          e_sc_noncoherent: head_result.e_sc_noncoherent,
          cn0: head_result.cn0,
          pll_metric: head_result.pll_metric,
          sc_metric: head_result.sc_metric,
          prompt_i_re: head_context.prompt_i_re,
          prompt_i_im: head_context.prompt_i_im,
          prompt_c_re: head_context.prompt_c_re,
          prompt_c_im: head_context.prompt_c_im
      };

endmodule

// Lock-metric smoothing and C/N0 of each record. The four smoothed sums of a
// channel live in a RAM and are updated in exact integer arithmetic by one
// subtract-shift-add chain, one sum per cycle. The excess of the prompt power
// over the noise gives C/N0 and is the denominator of the subcarrier metric,
// so that a loss of B1I power shows against the pilot. Every step runs at a
// fixed offset from the record's start.
module lnt_disc_lock
  import lnt_pkg::*;
  import lnt_disc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Record start, with the register values it will use
    input logic                             rec_valid,
    input logic        [   DISC_SLOT_W-1:0] rec_slot,
    input logic        [        CHAN_W-1:0] rec_channel,
    input logic                             rec_first,
    input logic                             rec_pilot,
    input logic        [      EPOCHS_W-1:0] rec_epochs,
    input logic        [SMOOTH_SHIFT_W-1:0] rec_shift,
    input logic signed [       SCALE_W-1:0] rec_scale,

    // Powers of the record's prompts and noise, at fixed offsets
    input operand_t power_sum,
    input operand_t power_diff,

    // Operands of the metric ratios
    output logic                       pll_metric_valid,
    output logic     [DISC_SLOT_W-1:0] pll_metric_slot,
    output operand_t                   pll_metric_num,
    output operand_t                   pll_metric_den,
    output logic                       sc_metric_valid,
    output logic     [DISC_SLOT_W-1:0] sc_metric_slot,
    output operand_t                   sc_metric_num,
    output operand_t                   sc_metric_den,

    output logic                   cn0_valid,
    output logic [DISC_SLOT_W-1:0] cn0_slot,
    output logic [      CN0_W-1:0] cn0
);

  // Arrival of the powers
  localparam int unsigned AT_B1I_VALID = AT_POWER_B1I + POWER_LATENCY;
  localparam int unsigned AT_NOISE_VALID = AT_POWER_NOISE + POWER_LATENCY;
  localparam int unsigned AT_PILOT_VALID = AT_POWER_PILOT + POWER_LATENCY;
  localparam int unsigned AT_NOISE_SCALE = AT_NOISE_VALID + 2;
  localparam int unsigned AT_NOISE_DONE = AT_NOISE_VALID + 4;

  // State read and write-back. The chain operands are registered a cycle
  // ahead of the chain, so the state is held from AT_CHAIN - 1.
  localparam int unsigned AT_READ = AT_CHAIN - 3;
  localparam int unsigned AT_HOLD = AT_CHAIN - 2;
  localparam int unsigned AT_OPERANDS = AT_CHAIN - 1;
  localparam int unsigned AT_WRITE = AT_CHAIN + 10;

  // C/N0
  localparam int unsigned AT_NOISE_LOG = AT_CHAIN + 6;
  localparam int unsigned AT_EXCESS = AT_CHAIN + 7;
  localparam int unsigned AT_EXCESS_LOG = AT_EXCESS + 2;
  localparam int unsigned AT_NOISE_LEVEL = AT_NOISE_LOG + LOG_LATENCY;
  localparam int unsigned AT_SIGNAL_LEVEL = AT_EXCESS_LOG + LOG_LATENCY;
  localparam int unsigned AT_BASE = AT_SIGNAL_LEVEL - 2;
  localparam int unsigned AT_CN0 = AT_SIGNAL_LEVEL + 3;
  localparam int unsigned LAST = AT_CN0;

  localparam int unsigned NUM_STEPS = 4;
  localparam int unsigned CHAIN_STAGES = 5;
  localparam int unsigned NINE_W = OPERAND_W + 4;
  localparam int unsigned FINE_W = 28;
  localparam int unsigned ROUND_SHIFT = LEVEL_FRAC_W - 8;

  // 30 dB plus half of the last reported bit, in 2^-16 dB
  localparam int unsigned CN0_BASE_DB = 30;
  localparam logic signed [FINE_W-1:0] CN0_BASE =
      FINE_W'((CN0_BASE_DB << LEVEL_FRAC_W) + (1 << (ROUND_SHIFT - 1)));
  localparam logic [CN0_W-1:0] CN0_MAX = '1;

  if ((AT_PILOT_VALID >= AT_CHAIN) || (AT_B1I_VALID >= AT_CHAIN)) begin : g_power_check
    $error("lnt_disc_lock: a power arrives after the smoothing chain starts");
  end

  if (AT_NOISE_DONE != AT_OPERANDS) begin : g_noise_check
    $error("lnt_disc_lock: the scaled noise is not ready as the chain operands are taken");
  end

  if ((AT_PLL_METRIC < AT_CHAIN + 9) || (AT_SC_METRIC < AT_CHAIN + 10) ||
      (AT_SC_METRIC > AT_CHAIN + 5 + PERIOD)) begin : g_metric_check
    $error("lnt_disc_lock: metric operands are asked for outside their window");
  end

  if (AT_SC_METRIC <= AT_EXCESS_LOG) begin : g_excess_check
    $error("lnt_disc_lock: the subcarrier metric is asked for before its denominator");
  end

  typedef enum logic [1:0] {
    STEP_NOISE = 2'd0,
    STEP_POWER = 2'd1,
    STEP_REAL = 2'd2,
    STEP_B1I_REAL = 2'd3
  } step_e;

  // Smoothed sums of one channel: Nbar, Pbar, Ibar and Jbar
  typedef struct packed {
    operand_t b1i_real;
    operand_t real_square;
    operand_t power;
    operand_t noise;
  } state_t;

  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic first;
    logic pilot;
    logic [EPOCHS_W-1:0] epochs;
    logic [SMOOTH_SHIFT_W-1:0] shift;
    logic signed [SCALE_W-1:0] scale;
  } info_t;

  typedef struct packed {
    step_e step;
    logic first;
    logic [SMOOTH_SHIFT_W-1:0] shift;
  } chain_t;

  // 10 log10(N) in 2^-16 dB
  function automatic logic [LEVEL_W-1:0] epochs_level(logic [EPOCHS_W-1:0] epochs);
    case (epochs)
      5'd2: return LEVEL_W'(197283);
      5'd3: return LEVEL_W'(312686);
      5'd4: return LEVEL_W'(394566);
      5'd5: return LEVEL_W'(458077);
      5'd6: return LEVEL_W'(509969);
      5'd7: return LEVEL_W'(553843);
      5'd8: return LEVEL_W'(591849);
      5'd9: return LEVEL_W'(625372);
      5'd10: return LEVEL_W'(655360);
      5'd11: return LEVEL_W'(682487);
      5'd12: return LEVEL_W'(707252);
      5'd13: return LEVEL_W'(730034);
      5'd14: return LEVEL_W'(751126);
      5'd15: return LEVEL_W'(770763);
      5'd16: return LEVEL_W'(789132);
      5'd17: return LEVEL_W'(806387);
      5'd18: return LEVEL_W'(822655);
      5'd19: return LEVEL_W'(838044);
      5'd20: return LEVEL_W'(852643);
      5'd21: return LEVEL_W'(866530);
      5'd22: return LEVEL_W'(879770);
      5'd23: return LEVEL_W'(892422);
      5'd24: return LEVEL_W'(904535);
      5'd25: return LEVEL_W'(916154);
      5'd26: return LEVEL_W'(927317);
      5'd27: return LEVEL_W'(938059);
      5'd28: return LEVEL_W'(948409);
      5'd29: return LEVEL_W'(958397);
      5'd30: return LEVEL_W'(968046);
      5'd31: return LEVEL_W'(977379);
      default: return '0;
    endcase
  endfunction

  // Record timeline
  logic [LAST:1] line_valid_q;
  logic [DISC_SLOT_W-1:0] line_slot_q[1:LAST];
  logic [LAST:0] at_valid;
  logic [DISC_SLOT_W-1:0] at_slot[LAST+1];
  info_t info_q[NUM_DISC_SLOTS];

  // Powers
  operand_t b1i_sum_q;
  operand_t b1i_diff_q;
  operand_t pilot_sum_q;
  operand_t pilot_diff_q;
  operand_t noise_delay_q[2];
  logic signed [NINE_W-1:0] nine;
  logic signed [NINE_W-1:0] noise_times_eight;
  logic noise_pilot_q;
  operand_t noise_extra;
  operand_t noise_scaled;

  // Smoothing chain
  state_t hold_q;
  state_t updated_q;
  logic [$bits(state_t)-1:0] read_data;
  logic [CHAIN_STAGES-1:0] chain_valid_q;
  chain_t chain_q[CHAIN_STAGES];
  logic issue_valid;
  chain_t issue;
  logic issue_pilot;
  logic issue_valid_q;
  chain_t issue_q;
  operand_t issue_sample;
  operand_t issue_sample_q;
  operand_t issue_state_q;
  operand_t late_state_q;
  operand_t delta;
  operand_t shifted_q;
  operand_t smoothed;

  // C/N0
  operand_t excess;
  logic excess_negative_q;
  logic [63:0] log_value;
  logic level_zero;
  level_t level;
  level_t noise_level_q;
  logic noise_zero_q;
  logic signed [FINE_W-1:0] base_q;
  logic signed [FINE_W-1:0] margin_q;
  logic signed [FINE_W-1:0] total_q;
  logic signed [FINE_W-1:0] reported;
  logic above_q;
  logic [CN0_W-1:0] cn0_q;

  assign at_valid = {line_valid_q, rec_valid};

  always_comb begin
    at_slot[0] = rec_slot;
    for (int unsigned k = 1; k <= LAST; k++) begin
      at_slot[k] = line_slot_q[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid_q <= '0;
    end else begin
      line_valid_q <= at_valid[LAST-1:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 1; k <= LAST; k++) begin
      line_slot_q[k] <= at_slot[k-1];
    end
  end

  always_ff @(posedge clk) begin
    if (rec_valid) begin
      info_q[rec_slot] <= info_t'{
          channel: rec_channel,
          first: rec_first,
          pilot: rec_pilot,
          epochs: rec_epochs,
          shift: rec_shift,
          scale: rec_scale
      };
    end
  end

  // Powers of the B1I and pilot prompts
  always_ff @(posedge clk) begin
    if (at_valid[AT_B1I_VALID]) begin
      b1i_sum_q  <= power_sum;
      b1i_diff_q <= power_diff;
    end
    if (at_valid[AT_PILOT_VALID]) begin
      pilot_sum_q  <= power_sum;
      pilot_diff_q <= power_diff;
    end
  end

  // Noise power, scaled to (73 n) >> 6 = n + ((9 n) >> 6) against the pilot prompt
  assign noise_times_eight = NINE_W'(power_sum) << 3;

  lnt_disc_add #(
      .WIDTH(NINE_W)
  ) u_nine (
      .clk     (clk),
      .subtract(1'b0),
      .a       (noise_times_eight),
      .b       (NINE_W'(power_sum)),
      .sum     (nine)
  );

  always_ff @(posedge clk) begin
    noise_delay_q[0] <= power_sum;
    noise_delay_q[1] <= noise_delay_q[0];
  end

  // The pilot flag is registered a cycle early to keep the slot lookup off the add
  always_ff @(posedge clk) begin
    noise_pilot_q <= info_q[at_slot[AT_NOISE_SCALE-1]].pilot;
  end

  assign noise_extra = noise_pilot_q ? OPERAND_W'(nine >>> 6) : operand_t'(0);

  lnt_disc_add #(
      .WIDTH(OPERAND_W)
  ) u_noise (
      .clk     (clk),
      .subtract(1'b0),
      .a       (noise_delay_q[1]),
      .b       (noise_extra),
      .sum     (noise_scaled)
  );

  // Smoothed sums of the channel
  lnt_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(state_t))
  ) u_state (
      .wr_clk   (clk),
      .wr_enable(at_valid[AT_WRITE]),
      .wr_addr  (info_q[at_slot[AT_WRITE]].channel),
      .wr_data  (updated_q),
      .rd_clk   (clk),
      .rd_enable(at_valid[AT_READ]),
      .rd_addr  (info_q[at_slot[AT_READ]].channel),
      .rd_data  (read_data)
  );

  always_ff @(posedge clk) begin
    if (at_valid[AT_HOLD]) begin
      hold_q <= state_t'(read_data);
    end
  end

  // Chain operands, one sum per cycle, registered the cycle before the issue
  always_comb begin
    issue_valid = 1'b0;
    issue = '0;
    issue_pilot = 1'b0;
    for (int unsigned s = 0; s < NUM_STEPS; s++) begin
      if (at_valid[AT_OPERANDS+s]) begin
        issue_valid = 1'b1;
        issue = chain_t'{
            step: step_e'(s),
            first: info_q[at_slot[AT_OPERANDS+s]].first,
            shift: info_q[at_slot[AT_OPERANDS+s]].shift
        };
        issue_pilot = info_q[at_slot[AT_OPERANDS+s]].pilot;
      end
    end
  end

  // The noise sample is taken straight from its add, on the cycle it is done
  always_comb begin
    case (issue.step)
      STEP_NOISE: issue_sample = noise_scaled;
      STEP_POWER: issue_sample = issue_pilot ? pilot_sum_q : b1i_sum_q;
      STEP_REAL: issue_sample = issue_pilot ? pilot_diff_q : b1i_diff_q;
      default: issue_sample = b1i_diff_q;
    endcase
  end

  function automatic operand_t state_field(state_t state, step_e step);
    case (step)
      STEP_NOISE: return state.noise;
      STEP_POWER: return state.power;
      STEP_REAL: return state.real_square;
      default: return state.b1i_real;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= issue_valid;
    end
  end

  // A first record loads its samples: the chain adds them to zero
  always_ff @(posedge clk) begin
    issue_q <= issue;
    if (issue_valid) begin
      issue_sample_q <= issue_sample;
      issue_state_q  <= issue.first ? operand_t'(0) : state_field(hold_q, issue.step);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_valid_q <= '0;
    end else begin
      chain_valid_q <= {chain_valid_q[CHAIN_STAGES-2:0], issue_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    chain_q[0] <= issue_q;
    for (int unsigned s = 1; s < CHAIN_STAGES; s++) begin
      chain_q[s] <= chain_q[s-1];
    end
  end

  lnt_disc_add #(
      .WIDTH(OPERAND_W)
  ) u_delta (
      .clk     (clk),
      .subtract(1'b1),
      .a       (issue_sample_q),
      .b       (issue_state_q),
      .sum     (delta)
  );

  always_ff @(posedge clk) begin
    if (chain_q[1].first) begin
      shifted_q <= delta;
    end else begin
      shifted_q <= delta >>> chain_q[1].shift;
    end
  end

  // The state is read again from the hold register, a cycle ahead of the add
  always_ff @(posedge clk) begin
    late_state_q <= chain_q[1].first ? operand_t'(0) : state_field(hold_q, chain_q[1].step);
  end

  lnt_disc_add #(
      .WIDTH(OPERAND_W)
  ) u_smooth (
      .clk     (clk),
      .subtract(1'b0),
      .a       (late_state_q),
      .b       (shifted_q),
      .sum     (smoothed)
  );

  always_ff @(posedge clk) begin
    if (chain_valid_q[CHAIN_STAGES-1]) begin
      case (chain_q[CHAIN_STAGES-1].step)
        STEP_NOISE: updated_q.noise <= smoothed;
        STEP_POWER: updated_q.power <= smoothed;
        STEP_REAL: updated_q.real_square <= smoothed;
        default: updated_q.b1i_real <= smoothed;
      endcase
    end
  end

  // Metric operands
  assign pll_metric_valid = at_valid[AT_PLL_METRIC];
  assign pll_metric_slot = at_slot[AT_PLL_METRIC];
  assign pll_metric_num = updated_q.real_square;
  assign pll_metric_den = updated_q.power;
  assign sc_metric_valid = at_valid[AT_SC_METRIC];
  assign sc_metric_slot = at_slot[AT_SC_METRIC];
  assign sc_metric_num = updated_q.b1i_real;

  // The subcarrier metric divides by the excess, which is the prompt's signal
  // power. It is cut to zero when Pbar is not above Nbar, so the ratio reads 0.
  assign sc_metric_den = excess_negative_q ? operand_t'(0) : excess;

  // Excess of signal over noise, and the two levels
  lnt_disc_add #(
      .WIDTH(OPERAND_W)
  ) u_excess (
      .clk     (clk),
      .subtract(1'b1),
      .a       (updated_q.power),
      .b       (updated_q.noise),
      .sum     (excess)
  );

  always_ff @(posedge clk) begin
    if (at_valid[AT_EXCESS_LOG]) begin
      excess_negative_q <= excess < 0;
    end
  end

  assign log_value = unsigned'(at_valid[AT_EXCESS_LOG] ? excess[63:0] : updated_q.noise[63:0]);

  lnt_disc_log u_log (
      .clk      (clk),
      .in_value (log_value),
      .out_zero (level_zero),
      .out_level(level)
  );

  always_ff @(posedge clk) begin
    if (at_valid[AT_NOISE_LEVEL]) begin
      noise_level_q <= level;
      noise_zero_q  <= level_zero;
    end
  end

  // Offset of the formula: 30 dB - 10 log10(N) + CN0_SCALE
  always_ff @(posedge clk) begin
    if (at_valid[AT_BASE]) begin
      base_q <= CN0_BASE - signed'(FINE_W'(epochs_level(info_q[at_slot[AT_BASE]].epochs)));
    end else if (at_valid[AT_BASE+1]) begin
      base_q <= base_q + (FINE_W'(info_q[at_slot[AT_BASE+1]].scale) <<< ROUND_SHIFT);
    end
  end

  always_ff @(posedge clk) begin
    if (at_valid[AT_SIGNAL_LEVEL]) begin
      margin_q <= signed'(FINE_W'(level)) - signed'(FINE_W'(noise_level_q));
      above_q  <= !excess_negative_q && !level_zero;
    end
    if (at_valid[AT_SIGNAL_LEVEL+1]) begin
      total_q <= margin_q + base_q;
    end
  end

  assign reported = total_q >>> ROUND_SHIFT;

  always_ff @(posedge clk) begin
    if (at_valid[AT_SIGNAL_LEVEL+2]) begin
      if (!above_q) begin
        cn0_q <= '0;
      end else if (noise_zero_q) begin
        cn0_q <= CN0_MAX;
      end else if (reported < 0) begin
        cn0_q <= '0;
      end else if (reported > signed'(FINE_W'(CN0_MAX))) begin
        cn0_q <= CN0_MAX;
      end else begin
        cn0_q <= reported[CN0_W-1:0];
      end
    end
  end

  assign cn0_valid = at_valid[AT_CN0];
  assign cn0_slot = at_slot[AT_CN0];
  assign cn0 = cn0_q;

endmodule

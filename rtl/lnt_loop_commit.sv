// Shadow writer of the loop. It takes one finished update at a time and writes
// its fields to the NCO shadow port in field order, then SHADOW_COMMIT with the
// field mask, the generation and the epoch tag. The pull-in slew is formed here
// from delta while the carrier and code fields go out.
module lnt_loop_commit
  import lnt_pkg::*;
  import lnt_loop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    take,
    input  update_t update,
    output logic    idle,

    input logic [FREQ_W-1:0] f_tick,

    lnt_shadow_if.source shadow
);

  localparam int unsigned NUM_FIELDS = 5;
  localparam int unsigned ROUNDED_W = DELTA_W + 1;

  localparam logic [ROUNDED_W-1:0] SLEW_HALF_STEP = ROUNDED_W'(1) << (SLEW_STEP_LOG2 - 1);
  localparam logic signed [FREQ_W-1:0] SLEW_UP = 32'sd1 <<< SLEW_STEP_LOG2;
  localparam logic signed [FREQ_W-1:0] SLEW_DOWN = -SLEW_UP;
  localparam logic [WORD_W-1:0] STEP_B1C_HALF = WORD_W'(1'b1) << lnt_nco_pkg::STEP_B1C;

  logic busy_q;
  update_t update_q;
  shadow_field_e field_q;
  logic slew_down_q;
  logic [SLEW_COUNT_W-1:0] slew_count_q;

  logic delta_negative;
  logic [DELTA_W-1:0] folded;
  logic [ROUNDED_W-1:0] magnitude;
  logic [ROUNDED_W-1:0] rounded;
  logic slew_en;
  logic [NUM_FIELDS-1:0] mask;
  logic needed;
  logic advance;
  logic [WORD_W-1:0] data;

  // Slew from delta: R = +-2^26, K_s = (|delta| + 2^25) >> 26. Since |delta|
  // stays within 2^32, K_s is at most 64 and the limit of 65535 is never met.
  assign delta_negative = update_q.delta[DELTA_W-1];
  assign folded = unsigned'(delta_negative ? ~update_q.delta : update_q.delta);
  assign magnitude = ROUNDED_W'(folded);
  assign rounded = magnitude + SLEW_HALF_STEP + ROUNDED_W'(delta_negative);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slew_down_q  <= 1'b0;
      slew_count_q <= '0;
    end else begin
      slew_down_q  <= delta_negative;
      slew_count_q <= SLEW_COUNT_W'(rounded >> SLEW_STEP_LOG2);
    end
  end

  // Fields of this update
  assign slew_en = update_q.slew_check && (slew_count_q != '0);
  assign mask = {update_q.step_b1c, slew_en, 1'b1, update_q.b1i_en, update_q.b1c_en};

  always_comb begin
    case (field_q)
      SHADOW_B1C_FREQ: needed = update_q.b1c_en;
      SHADOW_B1I_FREQ: needed = update_q.b1i_en;
      SHADOW_SLEW_RATE: needed = slew_en;
      SHADOW_SLEW_COUNT: needed = slew_en;
      SHADOW_STEP: needed = update_q.step_b1c;
      default: needed = 1'b1;
    endcase
  end

  always_comb begin
    data = '0;
    case (field_q)
      SHADOW_B1C_FREQ: data = update_q.b1c_freq;
      SHADOW_B1I_FREQ: data = update_q.b1i_freq;
      SHADOW_CODE_FREQ: data = update_q.code_freq;
      SHADOW_SLEW_RATE: data = unsigned'(slew_down_q ? SLEW_DOWN : SLEW_UP);
      SHADOW_SLEW_COUNT: data = WORD_W'(slew_count_q);
      SHADOW_STEP: data = STEP_B1C_HALF;
      default: begin
        data[lnt_nco_pkg::COMMIT_FIELDS_LSB+:NUM_FIELDS] = mask;
        data[lnt_nco_pkg::COMMIT_GEN_LSB+:GEN_W] = update_q.gen;
        data[lnt_nco_pkg::COMMIT_TAG_LSB+:EPOCH_W] = update_q.epoch;
      end
    endcase
  end

  // Field walk. The first slew field comes four cycles after the take at the
  // earliest, so the registered slew count is in place before it is needed.
  assign advance = busy_q && (!needed || shadow.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      field_q <= SHADOW_B1C_FREQ;
    end else if (!busy_q) begin
      if (take) begin
        busy_q  <= 1'b1;
        field_q <= SHADOW_B1C_FREQ;
      end
    end else if (advance) begin
      case (field_q)
        SHADOW_B1C_FREQ: field_q <= SHADOW_B1I_FREQ;
        SHADOW_B1I_FREQ: field_q <= SHADOW_CODE_FREQ;
        SHADOW_CODE_FREQ: field_q <= SHADOW_SLEW_RATE;
        SHADOW_SLEW_RATE: field_q <= SHADOW_SLEW_COUNT;
        SHADOW_SLEW_COUNT: field_q <= SHADOW_STEP;
        SHADOW_STEP: field_q <= SHADOW_COMMIT;
        default: busy_q <= 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_q <= '0;
    end else if (!busy_q && take) begin
      update_q <= update;
    end
  end

  // Shadow port
  assign shadow.valid = busy_q && needed;
  assign shadow.write = shadow_wr_t'{
          channel: update_q.channel,
          gen: update_q.gen,
          field: field_q,
          data: data
      };
  assign shadow.f_tick = f_tick;
  assign idle = !busy_q;

endmodule

// Level of an unsigned 64-bit value, 10 log10(x) in 2^-16 dB. The leading-one
// position gives whole octaves of 10 log10(2) dB, and the 16 bits below it
// are looked up in a 32-segment table of 10 log10(1 + f) with linear
// interpolation, which stays within 10^-3 dB of the exact level.
module lnt_disc_log
  import lnt_disc_pkg::*;
(
    input logic clk,

    input logic [63:0] in_value,

    output logic   out_zero,
    output level_t out_level
);

  localparam int unsigned VALUE_W = 64;
  localparam int unsigned EXP_W = $clog2(VALUE_W);
  localparam int unsigned FRACTION_W = 16;
  localparam int unsigned SEGMENT_W = 5;
  localparam int unsigned REST_W = FRACTION_W - SEGMENT_W;
  localparam int unsigned TABLE_W = 18;
  localparam int unsigned SLOPE_W = 14;
  localparam int unsigned INTERP_W = SLOPE_W + REST_W;

  // 10 log10(2) in 2^-16 dB
  localparam level_t OCTAVE = LEVEL_W'(197283);

  // 10 log10(1 + i/32) in 2^-16 dB
  function automatic logic [TABLE_W-1:0] segment_base(logic [SEGMENT_W-1:0] segment);
    case (segment)
      5'd0: return TABLE_W'(0);
      5'd1: return TABLE_W'(8758);
      5'd2: return TABLE_W'(17255);
      5'd3: return TABLE_W'(25505);
      5'd4: return TABLE_W'(33523);
      5'd5: return TABLE_W'(41322);
      5'd6: return TABLE_W'(48912);
      5'd7: return TABLE_W'(56305);
      5'd8: return TABLE_W'(63511);
      5'd9: return TABLE_W'(70539);
      5'd10: return TABLE_W'(77398);
      5'd11: return TABLE_W'(84095);
      5'd12: return TABLE_W'(90638);
      5'd13: return TABLE_W'(97034);
      5'd14: return TABLE_W'(103290);
      5'd15: return TABLE_W'(109411);
      5'd16: return TABLE_W'(115403);
      5'd17: return TABLE_W'(121272);
      5'd18: return TABLE_W'(127022);
      5'd19: return TABLE_W'(132658);
      5'd20: return TABLE_W'(138185);
      5'd21: return TABLE_W'(143606);
      5'd22: return TABLE_W'(148926);
      5'd23: return TABLE_W'(154149);
      5'd24: return TABLE_W'(159277);
      5'd25: return TABLE_W'(164315);
      5'd26: return TABLE_W'(169265);
      5'd27: return TABLE_W'(174130);
      5'd28: return TABLE_W'(178914);
      5'd29: return TABLE_W'(183619);
      5'd30: return TABLE_W'(188247);
      default: return TABLE_W'(192801);
    endcase
  endfunction

  // Rise over each segment, the next base less this one
  function automatic logic [SLOPE_W-1:0] segment_slope(logic [SEGMENT_W-1:0] segment);
    case (segment)
      5'd0: return SLOPE_W'(8758);
      5'd1: return SLOPE_W'(8497);
      5'd2: return SLOPE_W'(8250);
      5'd3: return SLOPE_W'(8018);
      5'd4: return SLOPE_W'(7799);
      5'd5: return SLOPE_W'(7590);
      5'd6: return SLOPE_W'(7393);
      5'd7: return SLOPE_W'(7206);
      5'd8: return SLOPE_W'(7028);
      5'd9: return SLOPE_W'(6859);
      5'd10: return SLOPE_W'(6697);
      5'd11: return SLOPE_W'(6543);
      5'd12: return SLOPE_W'(6396);
      5'd13: return SLOPE_W'(6256);
      5'd14: return SLOPE_W'(6121);
      5'd15: return SLOPE_W'(5992);
      5'd16: return SLOPE_W'(5869);
      5'd17: return SLOPE_W'(5750);
      5'd18: return SLOPE_W'(5636);
      5'd19: return SLOPE_W'(5527);
      5'd20: return SLOPE_W'(5421);
      5'd21: return SLOPE_W'(5320);
      5'd22: return SLOPE_W'(5223);
      5'd23: return SLOPE_W'(5128);
      5'd24: return SLOPE_W'(5038);
      5'd25: return SLOPE_W'(4950);
      5'd26: return SLOPE_W'(4865);
      5'd27: return SLOPE_W'(4784);
      5'd28: return SLOPE_W'(4705);
      5'd29: return SLOPE_W'(4628);
      5'd30: return SLOPE_W'(4554);
      default: return SLOPE_W'(4482);
    endcase
  endfunction

  function automatic logic [EXP_W-1:0] leading_zeros(logic [VALUE_W-1:0] value);
    logic [EXP_W-1:0] count;
    count = '1;
    for (int unsigned i = 0; i < VALUE_W; i++) begin
      if (value[i]) begin
        count = EXP_W'(VALUE_W - 1 - i);
      end
    end
    return count;
  endfunction

  logic [LOG_LATENCY-1:0] zero_q;

  logic [VALUE_W-1:0] value_q;
  logic [VALUE_W-1:0] count_value_q;
  logic [EXP_W-1:0] zeros_q;
  logic [EXP_W-1:0] exponent_q;
  logic [FRACTION_W-1:0] fraction_q;

  level_t exponent_level_q[3];
  logic [TABLE_W-1:0] base_q[2];
  logic [SLOPE_W-1:0] slope_q;
  logic [REST_W-1:0] rest_q;
  logic [SLOPE_W-1:0] interp_q;
  level_t mantissa_level_q;

  // Zero flag
  always_ff @(posedge clk) begin
    zero_q <= {zero_q[LOG_LATENCY-2:0], in_value == '0};
  end

  // Leading one and normalized fraction
  always_ff @(posedge clk) begin
    value_q <= in_value;
  end

  always_ff @(posedge clk) begin
    count_value_q <= value_q;
    zeros_q <= leading_zeros(value_q);
  end

  always_ff @(posedge clk) begin
    exponent_q <= ~zeros_q;
    fraction_q <= FRACTION_W'((count_value_q << zeros_q) >> (VALUE_W - 1 - FRACTION_W));
  end

  // Table and octaves
  always_ff @(posedge clk) begin
    base_q[0] <= segment_base(fraction_q[FRACTION_W-1-:SEGMENT_W]);
    slope_q <= segment_slope(fraction_q[FRACTION_W-1-:SEGMENT_W]);
    rest_q <= fraction_q[REST_W-1:0];
    exponent_level_q[0] <= LEVEL_W'(exponent_q) * OCTAVE;
  end

  // Interpolation
  always_ff @(posedge clk) begin
    interp_q <= SLOPE_W'((INTERP_W'(slope_q) * INTERP_W'(rest_q)) >> REST_W);
    base_q[1] <= base_q[0];
    exponent_level_q[1] <= exponent_level_q[0];
  end

  always_ff @(posedge clk) begin
    mantissa_level_q <= LEVEL_W'(base_q[1]) + LEVEL_W'(interp_q);
    exponent_level_q[2] <= exponent_level_q[1];
  end

  always_ff @(posedge clk) begin
    out_level <= exponent_level_q[2] + mantissa_level_q;
  end

  assign out_zero = zero_q[LOG_LATENCY-1];

endmodule

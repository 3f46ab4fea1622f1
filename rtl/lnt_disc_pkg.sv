// Widths, operation labels and schedule of the discriminator unit
package lnt_disc_pkg;

  // Records in flight, each with its own slot
  localparam int unsigned NUM_DISC_SLOTS = 8;
  localparam int unsigned DISC_SLOT_W = $clog2(NUM_DISC_SLOTS);

  // A record may start only once every PERIOD cycles, in phase 0
  localparam int unsigned PERIOD = 16;
  localparam int unsigned PERIOD_W = $clog2(PERIOD);

  // Wide operands: squares of 33-bit prompts, their differences and smoothed sums
  localparam int unsigned OPERAND_W = 66;
  localparam int unsigned SPAN_W = OPERAND_W - 1;
  localparam int unsigned SHIFT_W = $clog2(SPAN_W + 1);

  // Prompt after the BOC(6,1) fold-in, one bit wider than a sum
  localparam int unsigned PROMPT_W = 33;

  // Sums of a one-epoch integration kept for the one-epoch FLL. Two wiped
  // 26-bit partial sums, and P_C with its BOC(6,1) part, stay below 2^27.
  localparam int unsigned FLL_SUM_W = 28;
  localparam int unsigned FLL_TERMS = 3;
  localparam int unsigned FLL_EARLY = 0;
  localparam int unsigned FLL_PROMPT = 1;
  localparam int unsigned FLL_LATE = 2;

  // CORDIC: normalized inputs have their leading one at NORM_TOP
  localparam int unsigned CORDIC_ITER = 20;
  localparam int unsigned NORM_TOP = 29;
  localparam int unsigned WORK_W = 34;
  localparam int unsigned Z_W = 34;
  localparam int unsigned CORDIC_LATENCY = 2 * CORDIC_ITER + 5;

  // Pipeline depths of lnt_disc_power and lnt_disc_log. They are fixed by
  // the stages written there, and the schedule below relies on them.
  localparam int unsigned POWER_LATENCY = 7;
  localparam int unsigned LOG_LATENCY = 7;

  // Levels in 2^-16 dB
  localparam int unsigned LEVEL_W = 24;
  localparam int unsigned LEVEL_FRAC_W = 16;

  localparam int unsigned SCALE_W = 16;
  localparam int unsigned SMOOTH_SHIFT_W = 4;

  typedef logic signed [OPERAND_W-1:0] operand_t;
  typedef logic signed [WORK_W-1:0] work_t;
  typedef logic signed [PROMPT_W-1:0] prompt_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic signed [FLL_SUM_W-1:0] fll_sum_t;
  typedef fll_sum_t [FLL_TERMS-1:0] fll_terms_t;

  // Vectors sent through the CORDIC for one record, in issue order
  typedef enum logic [3:0] {
    OP_PROMPT_B1I = 4'd0,
    OP_EARLY = 4'd1,
    OP_LATE = 4'd2,
    OP_FLL = 4'd3,
    OP_PROMPT_PILOT = 4'd4,
    OP_DLL = 4'd5,
    OP_PLL_METRIC = 4'd6,
    OP_SC_METRIC = 4'd7,
    OP_FLL_LONG = 4'd8
  } cordic_op_e;

  typedef struct packed {
    cordic_op_e op;
    logic [DISC_SLOT_W-1:0] slot;
  } cordic_id_t;

  // Issue offsets in cycles after the record starts. The front end reads the
  // integration on offsets 0 to 3 and takes it on offset 3.
  localparam int unsigned AT_PROMPT_B1I = 0;
  localparam int unsigned AT_EARLY = 1;
  localparam int unsigned AT_LATE = 2;
  localparam int unsigned AT_FLL = 3;
  localparam int unsigned AT_PROMPT_PILOT = 4;
  localparam int unsigned AT_TAKE = 3;

  // One-epoch FLL: operands of early, late and prompt with the previous sums
  // taken on offsets 0 to 2, their sum complete on offset 7, issued on a free offset
  localparam int unsigned AT_FLL_EARLY = 0;
  localparam int unsigned AT_FLL_LATE = 1;
  localparam int unsigned AT_FLL_PROMPT = 2;
  localparam int unsigned AT_FLL_LONG = 8;
  // The DLL ratio waits for a free residue once both magnitudes are out
  localparam int unsigned DLL_WAIT = 5;
  localparam int unsigned AT_DLL = AT_LATE + CORDIC_LATENCY + 1 + DLL_WAIT;

  localparam int unsigned AT_POWER_B1I = 0;
  localparam int unsigned AT_POWER_NOISE = 1;
  localparam int unsigned AT_POWER_PILOT = 2;

  // Smoothing chain, fixed by the noise power that arrives last
  localparam int unsigned AT_CHAIN = AT_POWER_NOISE + POWER_LATENCY + 5;
  localparam int unsigned AT_PLL_METRIC = AT_CHAIN + 9;
  localparam int unsigned AT_SC_METRIC = AT_CHAIN + 10;

  // Last result of a record, the DLL ratio
  localparam int unsigned AT_DONE = AT_DLL + CORDIC_LATENCY + 1;

  // Two CORDIC issues of records one or more periods apart never meet
  function automatic bit issues_collide();
    int unsigned offsets[9];
    offsets = '{
        AT_PROMPT_B1I,
        AT_EARLY,
        AT_LATE,
        AT_FLL,
        AT_PROMPT_PILOT,
        AT_FLL_LONG,
        AT_DLL,
        AT_PLL_METRIC,
        AT_SC_METRIC
    };
    for (int i = 0; i < 9; i++) begin
      for (int j = i + 1; j < 9; j++) begin
        if ((offsets[i] % PERIOD) == (offsets[j] % PERIOD)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

endpackage

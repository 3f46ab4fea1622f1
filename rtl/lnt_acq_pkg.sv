// Sizes, request and result types and the wipe-off table of the acquisition engine
package lnt_acq_pkg;
  import lnt_pkg::*;

  // Capture
  localparam int unsigned GROUP_SAMPLES = 5;
  localparam int unsigned NUM_GROUPS = 32768;
  localparam int unsigned GROUP_W = $clog2(NUM_GROUPS);
  localparam int unsigned CAPTURE_SAMPLES = GROUP_SAMPLES * NUM_GROUPS;
  localparam int unsigned SAMPLE_COUNT_W = $clog2(CAPTURE_SAMPLES);
  localparam int unsigned GROUPS_PER_WORD = 4;
  localparam int unsigned SNAP_WORDS = NUM_GROUPS / GROUPS_PER_WORD;
  localparam int unsigned SNAP_ADDR_W = $clog2(SNAP_WORDS);
  localparam int unsigned SNAP_WORD_W = 32;

  // Wipe-off values and requantized groups
  localparam int unsigned TRIG_W = 3;
  localparam int unsigned Q_W = 4;
  localparam int unsigned GROUP_BYTE_W = 2 * Q_W;
  localparam int signed Q_MIN = -8;
  localparam int signed Q_MAX = 7;
  localparam int unsigned MIXED_W = SAMPLE_W + 3;
  localparam int unsigned GROUP_SUM_W = MIXED_W + 3;
  localparam int unsigned REQUANT_SHIFT = 6;
  localparam int unsigned REQUANT_ROUND = 32;

  // |COS| + |SIN| is at most 4 and |q| at most 8, so |z| <= 32
  localparam int unsigned Z_W = 7;

  // A block has at most 32,000 groups, so |A| <= 1,024,000 < 2^20
  localparam int unsigned ACC_SUM_W = 21;
  localparam int unsigned MAG_W = ACC_SUM_W - 1;
  localparam int unsigned MAG_HALF_W = MAG_W / 2;
  localparam int unsigned SQUARE_W = 2 * MAG_W;
  localparam int unsigned POWER_W = SQUARE_W + 1;
  localparam int unsigned POWER_SHIFT = 10;
  localparam int unsigned VALUE_W = 32;

  // Hypotheses and grid
  localparam int unsigned NUM_LANES = 512;
  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned HYP_W = ACQ_PHASE_W;
  localparam int unsigned HYPS_B1I = 2 * TICKS_B1I;
  localparam int unsigned HYPS_B1C = 2 * TICKS_B1C;
  localparam int unsigned PASS_W = 7;
  localparam int unsigned PASSES_B1I = (HYPS_B1I + NUM_LANES - 1) / NUM_LANES;
  localparam int unsigned PASSES_B1C = (HYPS_B1C + NUM_LANES - 1) / NUM_LANES;
  localparam int unsigned BIN_W = 8;
  localparam int unsigned STEP_W = 16;
  localparam int unsigned COH_W = 2;
  localparam int unsigned RATIO_W = 16;
  localparam int unsigned BLOCK_GROUPS = 8000;
  localparam int unsigned BLOCK_COUNT_W = $clog2(4 * BLOCK_GROUPS);
  localparam int unsigned BLOCK_W = 2;
  localparam int unsigned TEST_SHIFT = 8;

  // Confirmation search
  localparam int unsigned CONFIRM_BINS = 5;
  localparam int unsigned CONFIRM_BACK = NUM_LANES / 2;

  // Code copy
  localparam int unsigned CODE_WORD_W = 32;
  localparam int unsigned CODE_WORDS_B1I = (TICKS_B1I + CODE_WORD_W - 1) / CODE_WORD_W;
  localparam int unsigned CODE_WORDS_B1C = (TICKS_B1C / 2 + CODE_WORD_W - 1) / CODE_WORD_W;
  localparam int unsigned CODE_RAM_WORDS = CODE_WORDS_B1C;
  localparam int unsigned CODE_RAM_ADDR_W = $clog2(CODE_RAM_WORDS);
  localparam int unsigned CHIP_BIT_W = $clog2(CODE_WORD_W);

  // Lists and queues
  localparam int unsigned NUM_PEAKS = 4;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned RESULT_DEPTH = 4;
  localparam int unsigned HOST_LIMIT = 4;
  localparam int unsigned COUNT_W = 3;

  // One non-coherent entry leaves the dump bank every DRAIN_INTERVAL cycles
  localparam int unsigned DRAIN_INTERVAL = 4;

  // Largest DOPP_STEP per coherent block length
  localparam logic [STEP_W-1:0] STEP_LIMIT_1MS = 16'd53687;
  localparam logic [STEP_W-1:0] STEP_LIMIT_2MS = 16'd26843;
  localparam logic [STEP_W-1:0] STEP_LIMIT_3MS = 16'd17895;
  localparam logic [STEP_W-1:0] STEP_LIMIT_4MS = 16'd13421;

  // Register offsets in the acquisition window
  localparam logic [WINDOW_W-1:0] ACQ_CENTER = 12'h000;
  localparam logic [WINDOW_W-1:0] ACQ_CODE = 12'h004;
  localparam logic [WINDOW_W-1:0] ACQ_DOPP_START = 12'h008;
  localparam logic [WINDOW_W-1:0] ACQ_DOPP_STEP = 12'h00C;
  localparam logic [WINDOW_W-1:0] ACQ_GRID = 12'h010;
  localparam logic [WINDOW_W-1:0] ACQ_RATIO = 12'h014;
  localparam logic [WINDOW_W-1:0] ACQ_TAG = 12'h018;
  localparam logic [WINDOW_W-1:0] ACQ_PUSH = 12'h01C;
  localparam logic [WINDOW_W-1:0] ACQ_STATUS = 12'h020;
  localparam logic [WINDOW_W-1:0] ACQ_RES_STATUS = 12'h040;
  localparam logic [WINDOW_W-1:0] ACQ_RES_PEAK = 12'h044;
  localparam logic [WINDOW_W-1:0] ACQ_RES_SECOND = 12'h048;
  localparam logic [WINDOW_W-1:0] ACQ_RES_CODE_PHASE = 12'h04C;
  localparam logic [WINDOW_W-1:0] ACQ_RES_DOPPLER = 12'h050;
  localparam logic [WINDOW_W-1:0] ACQ_RES_INDEX_LO = 12'h054;
  localparam logic [WINDOW_W-1:0] ACQ_RES_INDEX_HI = 12'h058;
  localparam logic [WINDOW_W-1:0] ACQ_RES_POP = 12'h05C;

  localparam logic [RATIO_W-1:0] RATIO_RESET = 16'h0180;
  localparam logic [BIN_W-1:0] BINS_RESET = 8'd1;

  // One search request, as queued
  typedef struct packed {
    logic host;
    logic [CHAN_W-1:0] channel;
    logic [CODE_ENTRY_W-1:0] entry;
    logic boc;
    logic [FREQ_W-1:0] center;
    // DOPP_START, or the channel's d_last when centered is set
    logic [FREQ_W-1:0] dopp_start;
    logic centered;
    logic [STEP_W-1:0] step;
    logic [BIN_W-1:0] bin_count;
    logic [COH_W-1:0] coh;
    logic [RATIO_W-1:0] ratio;
    logic [TAG_W-1:0] tag;
  } request_t;

  // Outcome of one search
  typedef struct packed {
    logic detected;
    logic [VALUE_W-1:0] peak;
    logic [VALUE_W-1:0] second;
    logic [HYP_W-1:0] code_phase;
    logic [BIN_W-1:0] bin;
    logic [FREQ_W-1:0] doppler;
  } outcome_t;

  // Host result, as held in the result FIFO
  typedef struct packed {
    outcome_t outcome;
    logic [TAG_W-1:0] tag;
    logic [INDEX_W-1:0] index;
  } host_result_t;

  // Grid position of a pass. Hypothesis start + j sits in lane j. With wrap
  // clear, lanes past the last hypothesis are skipped, and with wrap set they
  // continue from hypothesis 0.
  typedef struct packed {
    logic [BIN_W-1:0] bin;
    logic [FREQ_W-1:0] doppler;
    logic [HYP_W-1:0] start;
    logic wrap;
  } pass_ctx_t;

  // A coherent block of a pass, carried with its accumulators
  typedef struct packed {
    logic first;
    logic last;
    pass_ctx_t pass;
  } block_ctx_t;

  // A final non-coherent sum offered to the peak list
  typedef struct packed {
    logic [VALUE_W-1:0] value;
    logic [HYP_W-1:0]   hyp;
    logic [BIN_W-1:0]   bin;
    logic [FREQ_W-1:0]  doppler;
  } candidate_t;

  typedef logic signed [TRIG_W-1:0] trig_t;

  // COS[k] = round(3 cos(2 pi (k + 1/2) / 32)), SIN[k] likewise
  function automatic trig_t wipe_cos(logic [CARRIER_IDX_W-1:0] k);
    logic [2:0] octant_step;
    trig_t value;
    // mirrored in odd octant pairs, negated in the middle half of the circle
    octant_step = k[3] ? ~k[2:0] : k[2:0];
    case (octant_step)
      3'd0, 3'd1, 3'd2: value = 3'sd3;
      3'd3, 3'd4: value = 3'sd2;
      3'd5, 3'd6: value = 3'sd1;
      default: value = 3'sd0;
    endcase
    return (k[4] != k[3]) ? -value : value;
  endfunction

  function automatic trig_t wipe_sin(logic [CARRIER_IDX_W-1:0] k);
    return wipe_cos(k - 5'd8);
  endfunction

  function automatic logic [STEP_W-1:0] step_limit(logic [COH_W-1:0] coh);
    case (coh)
      2'd0: return STEP_LIMIT_1MS;
      2'd1: return STEP_LIMIT_2MS;
      2'd2: return STEP_LIMIT_3MS;
      default: return STEP_LIMIT_4MS;
    endcase
  endfunction

  // Groups of one coherent block, minus one
  function automatic logic [BLOCK_COUNT_W-1:0] block_last_count(logic [COH_W-1:0] coh);
    return BLOCK_COUNT_W'((32'(coh) + 32'd1) * BLOCK_GROUPS - 32'd1);
  endfunction

  // Coherent blocks in a snapshot, minus one
  function automatic logic [BLOCK_W-1:0] blocks_last(logic [COH_W-1:0] coh);
    case (coh)
      2'd0: return 2'd3;
      2'd1: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

endpackage

// Shared widths, register map and field types of the Lenticular-GNSS baseband
package lnt_pkg;

  // Array sizes
  localparam int unsigned NUM_CHANNELS = 24;
  localparam int unsigned NUM_ENGINES = 3;
  localparam int unsigned NUM_SLOTS = 8;
  localparam int unsigned ROUND_CYCLES = 10;
  localparam int unsigned NUM_CORRELATORS = 9;
  localparam int unsigned NUM_COUNTERS = 16;
  localparam int unsigned NUM_CODE_ENTRIES = 64;
  localparam int unsigned NUM_SEC_ENTRIES = 64;
  localparam int unsigned NUM_PROFILES = 8;
  localparam int unsigned HIST_BINS = 16;

  // Widths
  localparam int unsigned CHAN_W = 5;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned ENGINE_W = 2;
  localparam int unsigned GEN_W = 8;
  localparam int unsigned SAMPLE_W = 8;
  localparam int unsigned INDEX_W = 48;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned FREQ_W = 32;
  localparam int unsigned CYCLES_W = 32;
  localparam int unsigned FRAC_W = 32;
  localparam int unsigned TICK_W = 15;
  localparam int unsigned EPOCH_W = 15;
  localparam int unsigned ACC_W = 26;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned CODE_ENTRY_W = 6;
  localparam int unsigned SEC_ENTRY_W = 6;
  localparam int unsigned PROFILE_W = 3;
  localparam int unsigned EPOCHS_W = 5;
  localparam int unsigned SPACING_W = 5;
  localparam int unsigned TAG_W = 8;

  // Code and frame constants
  localparam int unsigned TICKS_B1I = 2046;
  localparam int unsigned TICKS_B1C = 20460;
  localparam int unsigned TICKS_HALF_EPOCH = 1023;
  localparam int unsigned EPOCHS_PER_FRAME = 18000;
  localparam int unsigned MAX_EPOCHS = 20;
  localparam int unsigned SPACING_B1I_MAX = 24;
  localparam int unsigned SPACING_B1C_MAX = 8;

  // Register bus
  localparam int unsigned REG_ADDR_W = 20;
  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned REG_STRB_W = REG_DATA_W / 8;
  localparam int unsigned WINDOW_W = 12;

  typedef logic [REG_ADDR_W-1:0] reg_addr_t;
  typedef logic [REG_DATA_W-1:0] reg_data_t;

  // Unit windows
  localparam reg_addr_t GLOBAL_BASE = 20'h00000;
  localparam reg_addr_t SMP_BASE = 20'h01000;
  localparam reg_addr_t CHCFG_BASE = 20'h02000;
  localparam reg_addr_t CODE_BASE = 20'h03000;
  localparam reg_addr_t DUMP_BASE = 20'h04000;
  localparam reg_addr_t DISC_BASE = 20'h05000;
  localparam reg_addr_t LOOP_BASE = 20'h06000;
  localparam reg_addr_t SEQ_BASE = 20'h07000;
  localparam reg_addr_t MEAS_BASE = 20'h08000;
  localparam reg_addr_t ACQ_BASE = 20'h09000;
  localparam reg_addr_t DMA_BASE = 20'h0A000;
  localparam reg_addr_t NCO_BASE = 20'h10000;
  localparam reg_addr_t NCO_SIZE = 20'h01800;
  localparam reg_addr_t CODE_RAM_BASE = 20'h40000;
  localparam reg_addr_t CODE_RAM_SIZE = 20'h40000;
  localparam reg_addr_t SEC_RAM_BASE = 20'h80000;
  localparam reg_addr_t SEC_RAM_SIZE = 20'h04000;

  // Global registers
  localparam reg_addr_t REG_ID = 20'h000;
  localparam reg_addr_t REG_VERSION = 20'h004;
  localparam reg_addr_t REG_CAPS = 20'h008;
  localparam reg_addr_t REG_CTRL = 20'h010;
  localparam reg_addr_t REG_STATUS = 20'h014;
  localparam reg_addr_t REG_SCRATCH = 20'h018;
  localparam reg_addr_t REG_IRQ_STATUS = 20'h020;
  localparam reg_addr_t REG_IRQ_ENABLE = 20'h024;
  localparam reg_addr_t REG_IRQ_PENDING = 20'h028;
  localparam reg_addr_t REG_COUNTER0 = 20'h100;

  localparam reg_data_t ID_VALUE = 32'h4C4E_5447;
  localparam reg_data_t VERSION_VALUE = 32'h0001_0000;

  // Sample input registers, offsets in the lnt_smp_in window
  localparam reg_addr_t SMP_CFG = 20'h000;
  localparam reg_addr_t SMP_BLANK = 20'h004;
  localparam reg_addr_t SMP_HIST_CFG = 20'h008;
  localparam reg_addr_t SMP_HIST_SEQ = 20'h00C;
  localparam reg_addr_t SMP_DC_EST = 20'h010;
  localparam reg_addr_t SMP_STATUS = 20'h014;
  localparam reg_addr_t SMP_INDEX_LO = 20'h018;
  localparam reg_addr_t SMP_INDEX_HI = 20'h01C;
  localparam reg_addr_t SMP_TMARK_LO = 20'h020;
  localparam reg_addr_t SMP_TMARK_HI = 20'h024;
  localparam reg_addr_t SMP_TMARK_CTRL = 20'h028;
  localparam reg_addr_t SMP_HIST_BIN0 = 20'h040;

  // Channel configuration registers, offsets in a 32-byte channel block
  localparam reg_addr_t CH_STRIDE = 20'h020;
  localparam reg_addr_t CH_MODE = 20'h00;
  localparam reg_addr_t CH_SPACING = 20'h04;
  localparam reg_addr_t CH_CODES = 20'h08;
  localparam reg_addr_t CH_PROFILE = 20'h0C;
  localparam reg_addr_t CH_TAG = 20'h10;

  // NCO registers, offsets in a 256-byte channel block
  localparam reg_addr_t NCO_STRIDE = 20'h100;
  localparam reg_addr_t NCO_STG_B1C_PHASE = 20'h00;
  localparam reg_addr_t NCO_STG_B1C_FREQ = 20'h04;
  localparam reg_addr_t NCO_STG_B1I_PHASE = 20'h08;
  localparam reg_addr_t NCO_STG_B1I_FREQ = 20'h0C;
  localparam reg_addr_t NCO_STG_CODE_FRAC = 20'h10;
  localparam reg_addr_t NCO_STG_CODE_TICK = 20'h14;
  localparam reg_addr_t NCO_STG_CODE_FREQ = 20'h18;
  localparam reg_addr_t NCO_STG_EPOCH = 20'h1C;
  localparam reg_addr_t NCO_STG_START_LO = 20'h20;
  localparam reg_addr_t NCO_STG_START_HI = 20'h24;
  localparam reg_addr_t NCO_START = 20'h28;
  localparam reg_addr_t NCO_STATUS = 20'h2C;
  localparam reg_addr_t NCO_SHD_B1C_FREQ = 20'h40;
  localparam reg_addr_t NCO_SHD_B1I_FREQ = 20'h44;
  localparam reg_addr_t NCO_SHD_CODE_FREQ = 20'h48;
  localparam reg_addr_t NCO_SHD_SLEW_RATE = 20'h4C;
  localparam reg_addr_t NCO_SHD_SLEW_COUNT = 20'h50;
  localparam reg_addr_t NCO_SHD_STEP = 20'h54;
  localparam reg_addr_t NCO_COMMIT = 20'h5C;
  localparam reg_addr_t NCO_B1C_PHASE = 20'h80;
  localparam reg_addr_t NCO_B1C_CYCLES = 20'h84;
  localparam reg_addr_t NCO_B1C_FREQ = 20'h88;
  localparam reg_addr_t NCO_B1I_PHASE = 20'h8C;
  localparam reg_addr_t NCO_B1I_CYCLES = 20'h90;
  localparam reg_addr_t NCO_B1I_FREQ = 20'h94;
  localparam reg_addr_t NCO_CODE_FRAC = 20'h98;
  localparam reg_addr_t NCO_CODE_TICK = 20'h9C;
  localparam reg_addr_t NCO_CODE_FREQ = 20'hA0;
  localparam reg_addr_t NCO_EPOCH = 20'hA4;

  // Tracking modes
  typedef enum logic [2:0] {
    MODE_OFF = 3'd0,
    MODE_B1I_LEGACY = 3'd1,
    MODE_B1I_BPSK_LIKE = 3'd2,
    MODE_B1C_PILOT = 3'd3,
    MODE_B1C_DATA_PILOT = 3'd4,
    MODE_JOINT = 3'd5
  } mode_e;

  // Channel sequencer states
  typedef enum logic [3:0] {
    STATE_IDLE = 4'd0,
    STATE_HANDOFF = 4'd1,
    STATE_PULL_IN = 4'd2,
    STATE_PLL_LOCK = 4'd3,
    STATE_SC_ENABLE = 4'd4,
    STATE_AMBIGUITY = 4'd5,
    STATE_COHERENT = 4'd6,
    STATE_FALLBACK = 4'd7,
    STATE_REACQ = 4'd8
  } chan_state_e;

  // Loss and event counters; IRQ status bits 0 to 14 share these numbers
  typedef enum logic [3:0] {
    CNT_FIFO_OVERFLOW = 4'd0,
    CNT_SAMPLE_GAP = 4'd1,
    CNT_CHIP_UNDERRUN = 4'd2,
    CNT_PSUM_OVERFLOW = 4'd3,
    CNT_DUMPQ_OVERFLOW = 4'd4,
    CNT_LATE_UPDATE = 4'd5,
    CNT_STALE_DROP = 4'd6,
    CNT_MEAS_OVERRUN = 4'd7,
    CNT_RECFIFO_OVERFLOW = 4'd8,
    CNT_MEAS_RING_FULL = 4'd9,
    CNT_SYM_RING_FULL = 4'd10,
    CNT_DMA_RESP_ERR = 4'd11,
    CNT_BLANKED = 4'd12,
    CNT_REG_REFUSED = 4'd13,
    CNT_ACQ_REFUSED = 4'd14,
    CNT_RESERVED15 = 4'd15
  } counter_e;

  // Event-only IRQ status bits
  localparam int unsigned IRQ_HIST_READY = 16;
  localparam int unsigned IRQ_TIME_MARK = 17;
  localparam int unsigned IRQ_MEAS_EPOCH = 18;
  localparam int unsigned IRQ_CHAN_EVENT = 19;
  localparam int unsigned IRQ_ACQ_DONE = 20;
  localparam int unsigned IRQ_MEAS_RING_THR = 21;
  localparam int unsigned IRQ_SYM_RING_THR = 22;
  localparam int unsigned NUM_IRQ = 23;

  // Counter increments are small counts, since three lanes can report in one cycle
  localparam int unsigned EVENT_INC_W = 2;

  // Sample after conversion, DC removal and blanking
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
    logic [INDEX_W-1:0] index;
    logic epoch;
    logic blank;
    logic gap;
  } sample_t;

  // Per-channel configuration held by lnt_regs
  typedef struct packed {
    mode_e mode;
    logic [EPOCHS_W-1:0] epochs;
    logic dump_rec_en;
    logic sym_en;
    logic [SPACING_W-1:0] spacing_b1i;
    logic [SPACING_W-1:0] spacing_b1c;
    logic [CODE_ENTRY_W-1:0] code_b1i;
    logic [CODE_ENTRY_W-1:0] code_pilot;
    logic [CODE_ENTRY_W-1:0] code_data;
    logic [SEC_ENTRY_W-1:0] code_sec;
    logic [PROFILE_W-1:0] profile_pullin;
    logic [PROFILE_W-1:0] profile_lock;
    logic [PROFILE_W-1:0] profile_coherent;
    logic [PROFILE_W-1:0] profile_freq;
    logic [TAG_W-1:0] tag;
  } chan_cfg_t;

  // Global control bits
  typedef struct packed {
    logic dma_en;
    logic acq_en;
    logic track_en;
  } global_ctrl_t;

  // Correlator order in partial sums and dumps
  typedef enum logic [3:0] {
    CORR_B1I_E = 4'd0,
    CORR_B1I_P = 4'd1,
    CORR_B1I_L = 4'd2,
    CORR_PILOT_P = 4'd3,
    CORR_PILOT_E = 4'd4,
    CORR_PILOT_L = 4'd5,
    CORR_BOC6_P = 4'd6,
    CORR_DATA_P = 4'd7,
    CORR_NOISE = 4'd8
  } corr_e;

  localparam int unsigned SLEW_COUNT_W = 16;
  localparam int unsigned CN0_W = 16;
  localparam int unsigned METRIC_W = 16;

  // NCO words of one integration, written by lnt_nco at the dump that closes it
  // and read by lnt_dump when the integration's last partial sum is added
  typedef struct packed {
    // words in force during the integration, without slew offset
    logic [FREQ_W-1:0] b1c_freq;
    logic [FREQ_W-1:0] b1i_freq;
    logic [FREQ_W-1:0] code_freq;
    // slew and steps applied at the dump or start that began it, zero if none
    logic signed [FREQ_W-1:0] slew_rate;
    logic [SLEW_COUNT_W-1:0] slew_count;
    logic step_b1c;
    logic step_b1i;
    // carrier words and length in force from the closing dump on
    logic [FREQ_W-1:0] next_b1c_freq;
    logic [FREQ_W-1:0] next_b1i_freq;
    logic [EPOCHS_W-1:0] next_epochs;
    // (c - s) - round(c - s) in T_s, 2^32 per T_s, of the context after the
    // closing dump sample: 14 f - 2 (Phi_C - Phi_I) + 2^31, modulo 2^32
    logic signed [31:0] delay_resid;
  } force_t;

  localparam int unsigned B1I_CHIP_W = 11;
  localparam int unsigned B1C_CHIP_W = 14;
  localparam int unsigned CARRIER_IDX_W = 5;

  // Replica chips looked up by lnt_code_mem; a set bit is a chip of -1
  typedef struct packed {
    logic b1i_e;
    logic b1i_p;
    logic b1i_l;
    logic pilot_e;
    logic pilot_p;
    logic pilot_l;
    logic data_p;
    logic b1i_active;
    logic pilot_active;
    logic data_active;
    logic underrun;
  } chips_t;

  localparam int unsigned NH_OFFSET_W = 5;
  localparam int unsigned SEC_OFFSET_W = 11;

  // Secondary-code phases in force for a partial sum, applied by lnt_nco at dumps
  typedef struct packed {
    logic nh_valid;
    logic [NH_OFFSET_W-1:0] nh_offset;
    logic sec_valid;
    logic [SEC_OFFSET_W-1:0] sec_offset;
  } wipe_t;

  // One slot of one round, from lnt_nco through lnt_code_mem to lnt_corr
  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0] gen;
    mode_e mode;
    logic active;
    logic load;
    logic push;
    logic push_last;
    logic push_half;
    logic [EPOCH_W-1:0] push_epoch;
    wipe_t push_wipe;
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
    logic [CARRIER_IDX_W-1:0] b1c_carrier;
    logic [CARRIER_IDX_W-1:0] b1i_carrier;
    logic [B1I_CHIP_W-1:0] b1i_chip_e;
    logic [B1I_CHIP_W-1:0] b1i_chip_p;
    logic [B1I_CHIP_W-1:0] b1i_chip_l;
    logic [B1C_CHIP_W-1:0] b1c_chip_e;
    logic [B1C_CHIP_W-1:0] b1c_chip_p;
    logic [B1C_CHIP_W-1:0] b1c_chip_l;
    // replica sign bits, set for -1 as in chips_t
    logic boc_e;
    logic boc_p;
    logic boc_l;
    logic boc6_p;
    logic prbs;
    chips_t chips;
    // row of the closing push's words in lnt_nco, valid with push_last
    logic push_parity;
  } slot_t;

  typedef logic signed [ACC_W-1:0] acc_t;

  // Half-epoch partial sums of one channel, from lnt_corr to lnt_dump
  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    logic half;
    logic last;
    logic underrun;
    logic lost;
    wipe_t wipe;
    // row of the integration's words in lnt_nco, valid with last
    logic parity;
    acc_t [NUM_CORRELATORS-1:0] sum_i;
    acc_t [NUM_CORRELATORS-1:0] sum_q;
  } psum_t;

  localparam int unsigned INTG_W = 32;
  localparam int unsigned FLL_W = 64;

  typedef logic signed [INTG_W-1:0] intg_sum_t;

  // Symbol sums from lnt_dump
  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    logic kind;
    logic [TAG_W-1:0] tag;
    intg_sum_t sum_i;
    intg_sum_t sum_q;
  } sym_t;

  // Completed integration from lnt_dump to lnt_disc
  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    logic [EPOCHS_W-1:0] epochs;
    mode_e mode;
    logic first;
    logic underrun;
    logic lost;
    // phases of the closing partial sum and the words of the integration
    wipe_t wipe;
    force_t in_force;
    intg_sum_t [NUM_CORRELATORS-1:0] sum_i;
    intg_sum_t [NUM_CORRELATORS-1:0] sum_q;
    logic signed [FLL_W-1:0] fll_cross;
    logic signed [FLL_W-1:0] fll_dot;
  } intg_t;

  // Angles in 2^-32 cycle, ratios with 2^31 for one
  typedef logic signed [31:0] angle_t;
  typedef logic signed [31:0] ratio_t;

  // Discriminators of one integration, from lnt_disc to lnt_chan_seq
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
    // PLL prompt and type taken from the sequencer levels
    logic pref_pilot;
    logic pll_four_quadrant;
    angle_t e_pll;
    angle_t e_fll;
    // one-epoch FLL: half the two-quadrant angle of the sum over E, P, L of
    // X_k conj(X_k-1), for consecutive one-epoch integrations of one
    // generation on one prompt, else 0
    angle_t e_fll_long;
    ratio_t dll;
    angle_t e_sc_coherent;
    angle_t e_sc_noncoherent;
    logic [CN0_W-1:0] cn0;
    logic signed [METRIC_W-1:0] pll_metric;
    logic signed [METRIC_W-1:0] sc_metric;
    // B1I prompt and combined pilot prompt, after secondary wipe-off
    intg_sum_t prompt_i_re;
    intg_sum_t prompt_i_im;
    intg_sum_t prompt_c_re;
    intg_sum_t prompt_c_im;
  } disc_t;

  // One loop update, from lnt_chan_seq to lnt_loop
  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    logic [EPOCHS_W-1:0] epochs;
    mode_e mode;
    // sequencer state in which the integration ran, selects the profile
    chan_state_e state;
    // the integration ran in the frequency-pull phase at the start of PULL_IN
    logic freq_pull;
    logic first;
    // clear in manual operation and for a channel the sequencer is stopping
    logic commit;
    logic sc_closed;
    logic step_b1c;
    angle_t e_pll;
    angle_t e_fll;
    angle_t e_fll_long;
    ratio_t dll;
    angle_t e_sc;
    force_t in_force;
  } loop_req_t;

  // Acquisition result for a sequencer request, from lnt_acq to lnt_chan_seq
  localparam int unsigned ACQ_PHASE_W = 16;

  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    // the confirmation search also detected; 0 is a failed attempt
    logic detected;
    // code phase of the confirmed peak in half-ticks, h
    logic [ACQ_PHASE_W-1:0] code_phase;
    // carrier word of the confirmed peak's bin relative to the center, W_b
    logic [FREQ_W-1:0] doppler;
    // sample index of the confirmation snapshot's first sample, S0
    logic [INDEX_W-1:0] index;
  } acq_res_t;

  // Start of a channel by the sequencer at a handoff, to lnt_nco
  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [INDEX_W-1:0] start;
    logic [TICK_W-1:0] tick;
    logic [FRAC_W-1:0] frac;
    logic [EPOCH_W-1:0] epoch;
    logic [FREQ_W-1:0] b1c_freq;
    logic [FREQ_W-1:0] b1i_freq;
    logic [FREQ_W-1:0] code_freq;
  } handoff_t;

  // One measurement record, from lnt_meas to lnt_dma
  localparam int unsigned COMB_INT_W = 29;

  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    mode_e mode;
    chan_state_e state;
    logic [TAG_W-1:0] tag;
    logic gap;
    logic comb_valid;
    logic pll_locked;
    logic code_locked;
    logic sc_locked;
    logic [INDEX_W-1:0] index;
    logic [CN0_W-1:0] cn0;
    logic [FRAC_W-1:0] code_frac;
    logic [TICK_W-1:0] code_tick;
    logic [PHASE_W-1:0] b1c_phase;
    logic [CYCLES_W-1:0] b1c_cycles;
    logic [PHASE_W-1:0] b1i_phase;
    logic [CYCLES_W-1:0] b1i_cycles;
    logic [FRAC_W-1:0] comb_frac;
    logic [COMB_INT_W-1:0] comb_int;
    logic [FREQ_W-1:0] b1c_freq;
    logic [FREQ_W-1:0] b1i_freq;
  } meas_rec_t;

  // Shadow register fields written by lnt_loop
  typedef enum logic [2:0] {
    SHADOW_B1C_FREQ = 3'd0,
    SHADOW_B1I_FREQ = 3'd1,
    SHADOW_CODE_FREQ = 3'd2,
    SHADOW_SLEW_RATE = 3'd3,
    SHADOW_SLEW_COUNT = 3'd4,
    SHADOW_STEP = 3'd5,
    SHADOW_COMMIT = 3'd7
  } shadow_field_e;

  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    shadow_field_e field;
    logic [31:0] data;
  } shadow_wr_t;

  // NCO state latched at a measurement epoch, one entry per slot
  typedef struct packed {
    logic active;
    logic [GEN_W-1:0] gen;
    logic [PHASE_W-1:0] b1c_phase;
    logic [CYCLES_W-1:0] b1c_cycles;
    logic [FREQ_W-1:0] b1c_freq;
    logic [PHASE_W-1:0] b1i_phase;
    logic [CYCLES_W-1:0] b1i_cycles;
    logic [FREQ_W-1:0] b1i_freq;
    logic [FRAC_W-1:0] code_frac;
    logic [TICK_W-1:0] code_tick;
    logic [FREQ_W-1:0] code_freq;
    logic [EPOCH_W-1:0] epoch;
  } latch_t;

  // Modes that carry B1I data bits, in which N must divide 20
  function automatic logic mode_has_b1i_data(mode_e mode);
    return (mode == MODE_B1I_LEGACY) || (mode == MODE_B1I_BPSK_LIKE) || (mode == MODE_JOINT);
  endfunction

  function automatic logic mode_has_b1c(mode_e mode);
    return (mode == MODE_B1I_BPSK_LIKE) || (mode == MODE_B1C_PILOT) ||
        (mode == MODE_B1C_DATA_PILOT) || (mode == MODE_JOINT);
  endfunction

  function automatic logic epochs_divide_20(logic [EPOCHS_W-1:0] epochs);
    return (epochs == 5'd1) || (epochs == 5'd2) || (epochs == 5'd4) || (epochs == 5'd5) ||
        (epochs == 5'd10) || (epochs == 5'd20);
  endfunction

endpackage

// Record formatter. A round-robin arbiter takes one record at a time from the
// measurement, symbol and dump-record inputs, decides whether it enters the
// record FIFO, and then writes its words one per cycle. The input stays valid
// while its words are read and is acknowledged with the last word, so no copy
// of the record is kept here. A record that is refused is acknowledged one
// cycle after it was picked.
module lnt_dma_format
  import lnt_pkg::*;
  import lnt_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lnt_meas_rec_if.sink meas_rec,
    lnt_sym_if.sink      sym,
    lnt_intg_if.sink     dump_rec,

    input logic                 dma_en,
    input logic [NUM_RINGS-1:0] ring_en,

    // Space in the record FIFO
    input  fifo_level_t free_words,
    output logic        reserve,
    output rec_len_t    reserve_words,

    // Words into the record FIFO
    output logic      word_valid,
    output word_t     word_data,
    output logic      word_last,
    output rec_type_e word_type,

    output logic overflow
);

  localparam int unsigned NUM_SOURCES = 3;
  localparam int unsigned BODY_W = WORD_W - 2 - CHAN_W - GEN_W - EPOCH_W;
  localparam int unsigned MEAS_FLAGS = 5;
  localparam int unsigned STATE_W = 4;
  localparam int unsigned MODE_W = 3;
  localparam int unsigned MEAS_ZERO_W = BODY_W - MEAS_FLAGS - TAG_W - STATE_W - MODE_W;
  localparam int unsigned TICK_PAD_W = WORD_W - FRAC_W - TICK_W;
  localparam int unsigned COMB_PAD_W = WORD_W - FRAC_W - COMB_INT_W;
  localparam int unsigned DUMP_SUM_WORD = 3;

  typedef enum logic [1:0] {
    SRC_MEAS = 2'd0,
    SRC_SYM  = 2'd1,
    SRC_DUMP = 2'd2
  } source_e;

  // Header word
  typedef struct packed {
    logic [BODY_W-1:0] body;
    logic [EPOCH_W-1:0] epoch;
    logic [GEN_W-1:0] gen;
    logic [CHAN_W-1:0] channel;
    rec_type_e rec_type;
  } header_t;

  typedef struct packed {
    logic [MEAS_ZERO_W-1:0] zero;
    logic sc_locked;
    logic code_locked;
    logic pll_locked;
    logic comb_valid;
    logic gap;
    logic [TAG_W-1:0] tag;
    chan_state_e state;
    mode_e mode;
  } meas_body_t;

  typedef struct packed {
    logic [BODY_W-TAG_W-2:0] zero;
    logic [TAG_W-1:0] tag;
    logic kind;
  } sym_body_t;

  typedef struct packed {
    logic [BODY_W-SLEW_COUNT_W-EPOCHS_W-6:0] zero;
    logic [SLEW_COUNT_W-1:0] slew_count;
    logic lost;
    logic underrun;
    logic first;
    logic step_b1i;
    logic step_b1c;
    logic [EPOCHS_W-1:0] epochs;
  } dump_body_t;

  function automatic source_e next_source(source_e source);
    case (source)
      SRC_MEAS: return SRC_SYM;
      SRC_SYM:  return SRC_DUMP;
      default:  return SRC_MEAS;
    endcase
  endfunction

  function automatic rec_type_e source_type(source_e source);
    case (source)
      SRC_MEAS: return REC_MEAS;
      SRC_SYM:  return REC_SYM;
      default:  return REC_DUMP;
    endcase
  endfunction

  logic [NUM_SOURCES-1:0] request;
  logic pick_valid;
  source_e pick;
  source_e candidate;
  rec_type_e pick_type;
  rec_len_t pick_words;
  logic pick_enabled;
  logic pick_fits;

  logic busy_q;
  logic keep_q;
  source_e source_q;
  source_e last_q;
  rec_len_t word_q;
  rec_len_t last_word_q;
  logic done_q;
  logic done_next;

  meas_body_t meas_body;
  sym_body_t sym_body;
  dump_body_t dump_body;

  // Word tables padded to a power of two, so no select runs past the end
  word_t [2**$clog2(MEAS_WORDS)-1:0] meas_words;
  word_t [SYM_WORDS-1:0] sym_words;
  word_t [2**REC_LEN_W-1:0] dump_words;
  word_t word;

  logic word_valid_q;
  word_t word_data_q;
  logic word_last_q;
  rec_type_e word_type_q;
  logic overflow_q;

  // Arbitration, starting after the source served last
  assign request[SRC_MEAS] = meas_rec.valid;
  assign request[SRC_SYM]  = sym.valid;
  assign request[SRC_DUMP] = dump_rec.valid;

  always_comb begin
    pick_valid = 1'b0;
    pick = SRC_MEAS;
    candidate = last_q;
    for (int unsigned step = 0; step < NUM_SOURCES; step++) begin
      candidate = next_source(candidate);
      if (!pick_valid && request[candidate]) begin
        pick_valid = 1'b1;
        pick = candidate;
      end
    end
  end

  // Admission
  assign pick_type = source_type(pick);
  assign pick_words = rec_words(pick_type);
  assign pick_enabled = dma_en && ring_en[rec_ring(pick_type)];
  assign pick_fits = FIFO_LEVEL_W'(pick_words) <= free_words;

  assign reserve = !busy_q && pick_valid && pick_enabled && pick_fits;
  assign reserve_words = pick_words;

  // Record sequencing. The acknowledge comes from a register, because the
  // sources pop their queues on it in the same cycle, so we decide it one cycle
  // ahead. Every record has at least two words, so only a refused record is
  // acknowledged in the cycle after it was picked.
  always_comb begin
    if (!busy_q) begin
      done_next = pick_valid && !(pick_enabled && pick_fits);
    end else begin
      done_next = !done_q && (word_q + 1'b1 == last_word_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      keep_q <= 1'b0;
      source_q <= SRC_MEAS;
      last_q <= SRC_DUMP;
      word_q <= '0;
      last_word_q <= '0;
      done_q <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      done_q <= done_next;
      overflow_q <= 1'b0;
      if (!busy_q) begin
        if (pick_valid) begin
          busy_q <= 1'b1;
          keep_q <= pick_enabled && pick_fits;
          source_q <= pick;
          last_q <= pick;
          word_q <= '0;
          last_word_q <= pick_words - 1'b1;
          overflow_q <= pick_enabled && !pick_fits;
        end
      end else if (done_q) begin
        busy_q <= 1'b0;
      end else begin
        word_q <= word_q + 1'b1;
      end
    end
  end

  // The sources hold their record until this acknowledge
  assign meas_rec.ready = done_q && (source_q == SRC_MEAS);
  assign sym.ready = done_q && (source_q == SRC_SYM);
  assign dump_rec.ready = done_q && (source_q == SRC_DUMP);

  // Measurement record
  always_comb begin
    meas_body = '0;
    meas_body.sc_locked = meas_rec.rec.sc_locked;
    meas_body.code_locked = meas_rec.rec.code_locked;
    meas_body.pll_locked = meas_rec.rec.pll_locked;
    meas_body.comb_valid = meas_rec.rec.comb_valid;
    meas_body.gap = meas_rec.rec.gap;
    meas_body.tag = meas_rec.rec.tag;
    meas_body.state = meas_rec.rec.state;
    meas_body.mode = meas_rec.rec.mode;
  end

  always_comb begin
    meas_words = '0;
    meas_words[0] = header_t'{
        body: meas_body,
        epoch: meas_rec.rec.epoch,
        gen: meas_rec.rec.gen,
        channel: meas_rec.rec.channel,
        rec_type: REC_MEAS
    };
    meas_words[1] = {meas_rec.rec.cn0, meas_rec.rec.index};
    meas_words[2] = {TICK_PAD_W'(0), meas_rec.rec.code_tick, meas_rec.rec.code_frac};
    meas_words[3] = {meas_rec.rec.b1c_cycles, meas_rec.rec.b1c_phase};
    meas_words[4] = {meas_rec.rec.b1i_cycles, meas_rec.rec.b1i_phase};
    meas_words[5] = {COMB_PAD_W'(0), meas_rec.rec.comb_int, meas_rec.rec.comb_frac};
    meas_words[6] = {meas_rec.rec.b1i_freq, meas_rec.rec.b1c_freq};
  end

  // Symbol record
  always_comb begin
    sym_body = '0;
    sym_body.tag = sym.sym.tag;
    sym_body.kind = sym.sym.kind;
  end

  always_comb begin
    sym_words[0] = header_t'{
        body: sym_body,
        epoch: sym.sym.epoch,
        gen: sym.sym.gen,
        channel: sym.sym.channel,
        rec_type: REC_SYM
    };
    sym_words[1] = {sym.sym.sum_q, sym.sym.sum_i};
  end

  // Dump record
  always_comb begin
    dump_body = '0;
    dump_body.slew_count = dump_rec.intg.in_force.slew_count;
    dump_body.lost = dump_rec.intg.lost;
    dump_body.underrun = dump_rec.intg.underrun;
    dump_body.first = dump_rec.intg.first;
    dump_body.step_b1i = dump_rec.intg.in_force.step_b1i;
    dump_body.step_b1c = dump_rec.intg.in_force.step_b1c;
    dump_body.epochs = dump_rec.intg.epochs;
  end

  always_comb begin
    dump_words = '0;
    dump_words[0] = header_t'{
        body: dump_body,
        epoch: dump_rec.intg.epoch,
        gen: dump_rec.intg.gen,
        channel: dump_rec.intg.channel,
        rec_type: REC_DUMP
    };
    dump_words[1] = {dump_rec.intg.in_force.b1i_freq, dump_rec.intg.in_force.b1c_freq};
    dump_words[2] = {dump_rec.intg.in_force.slew_rate, dump_rec.intg.in_force.code_freq};
    for (int unsigned k = 0; k < NUM_CORRELATORS; k++) begin
      dump_words[DUMP_SUM_WORD+k] = {dump_rec.intg.sum_q[k], dump_rec.intg.sum_i[k]};
    end
  end

  // Word select
  always_comb begin
    case (source_q)
      SRC_MEAS: word = meas_words[word_q[2:0]];
      SRC_SYM:  word = sym_words[word_q[0]];
      default:  word = dump_words[word_q];
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= busy_q && keep_q;
    end
  end

  always_ff @(posedge clk) begin
    word_data_q <= word;
    word_last_q <= word_q == last_word_q;
    word_type_q <= source_type(source_q);
  end

  assign word_valid = word_valid_q;
  assign word_data  = word_data_q;
  assign word_last  = word_last_q;
  assign word_type  = word_type_q;
  assign overflow   = overflow_q;

endmodule

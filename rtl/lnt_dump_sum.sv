// Back end of the integration pipeline: FLL piece products (X), partial
// products (Y), full products and the channel's state read (Z), the sums of
// the FLL terms, the state masked to the base of the add and the wiped
// addends (E), accumulation into the channel's sums (F), and write-back with
// the record pushes (W). These stages never stall, so an operation handed
// over by the lookup stage writes back exactly six cycles later.
module lnt_dump_sum
  import lnt_pkg::*;
#(
    parameter int unsigned PROMPT_W  = ACC_W + 1,
    parameter int unsigned FLL_TERMS = 3
) (
    input logic clk,
    input logic rst_n,

    // Operation leaving the lookup stage
    input logic                              op_valid,
    input logic                              op_init,
    input logic        [         CHAN_W-1:0] op_channel,
    input logic        [          GEN_W-1:0] op_gen,
    input mode_e                             op_mode,
    input logic        [        EPOCH_W-1:0] op_epoch,
    input logic                              op_last,
    input logic                              op_underrun,
    input wipe_t                             op_wipe,
    input logic                              op_parity,
    input logic                              op_lost,
    input logic                              op_fresh,
    input logic                              op_first,
    input logic                              op_fll_product,
    input logic                              op_sym_kind,
    input logic                              op_sym_load,
    input logic                              op_sym_done,
    input acc_t        [NUM_CORRELATORS-1:0] op_sum_i,
    input acc_t        [NUM_CORRELATORS-1:0] op_sum_q,
    input logic                              op_nh_negate,
    input logic                              op_sec_negate,
    input logic signed [FLL_TERMS-1:0][PROMPT_W-1:0] op_h1_re,
    input logic signed [FLL_TERMS-1:0][PROMPT_W-1:0] op_h1_im,
    input logic signed [FLL_TERMS-1:0][PROMPT_W-1:0] op_h1_re_dot,
    input logic signed [FLL_TERMS-1:0][PROMPT_W-1:0] op_h1_im_dot,
    input logic signed [FLL_TERMS-1:0][PROMPT_W-1:0] op_h2_re,
    input logic signed [FLL_TERMS-1:0][PROMPT_W-1:0] op_h2_im,

    // Channels with an operation in these stages
    output logic [NUM_CHANNELS-1:0] busy,

    // Write-back
    output logic init_done,
    output logic intg_push,
    output intg_t intg_record,
    input logic intg_full,
    output logic queue_overflow,
    output logic words_read,
    output logic [CHAN_W-1:0] words_channel,
    output logic words_parity,
    input force_t words,
    output logic sym_push,
    output sym_t sym_record,
    input chan_cfg_t [NUM_CHANNELS-1:0] chan_cfg
);

  localparam int unsigned FRAME_LAST = EPOCHS_PER_FRAME - 1;
  localparam logic [EPOCH_W:0] SPAN_MAX = 16'd30;
  localparam logic signed [FLL_W-1:0] FLL_ZERO = '0;
  localparam int unsigned FLL_BLOCK_W = 16;
  localparam int unsigned FLL_BLOCKS = FLL_W / FLL_BLOCK_W;

  if (FLL_W % FLL_BLOCK_W != 0) begin : g_block_check
    $error("lnt_dump_sum needs FLL_W to be a whole number of FLL blocks");
  end

  typedef logic [INTG_W-1:0] word_t;
  typedef acc_t [NUM_CORRELATORS-1:0] acc_array_t;
  typedef intg_sum_t [NUM_CORRELATORS-1:0] sum_array_t;

  typedef struct packed {
    sum_array_t sum_i;
    sum_array_t sum_q;
    logic signed [FLL_W-1:0] fll_cross;
    logic signed [FLL_W-1:0] fll_dot;
    intg_sum_t sym_i;
    intg_sum_t sym_q;
    logic [EPOCH_W-1:0] start_epoch;
    logic underrun;
    logic lost;
  } state_t;

  typedef struct packed {
    logic init;
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    mode_e mode;
    logic [EPOCH_W-1:0] epoch;
    logic last;
    logic underrun;
    wipe_t wipe;
    logic parity;
  } tag_t;

  typedef struct packed {
    logic fresh;
    logic first;
    logic lost;
    logic fll_product;
    logic sym_kind;
    logic sym_load;
    logic sym_done;
  } flags_t;

  function automatic logic [EPOCH_W-1:0] next_epoch(logic [EPOCH_W-1:0] epoch);
    return (epoch == EPOCH_W'(FRAME_LAST)) ? '0 : epoch + 1'b1;
  endfunction

  logic x_valid;
  tag_t x_tag;
  flags_t x_flags;
  acc_array_t x_sum_i;
  acc_array_t x_sum_q;
  logic x_nh_negate;
  logic x_sec_negate;

  logic y_valid;
  tag_t y_tag;
  flags_t y_flags;
  acc_array_t y_sum_i;
  acc_array_t y_sum_q;
  logic y_nh_negate;
  logic y_sec_negate;

  logic z_valid;
  tag_t z_tag;
  flags_t z_flags;
  acc_array_t z_sum_i;
  acc_array_t z_sum_q;
  logic z_nh_negate;
  logic z_sec_negate;

  logic e_valid;
  tag_t e_tag;
  flags_t e_flags;
  acc_array_t e_sum_i;
  acc_array_t e_sum_q;
  logic e_nh_negate;
  logic e_sec_negate;

  logic f_valid;
  tag_t f_tag;
  // The FLL and symbol load flags are used up in stage E
  /* verilator lint_off UNUSEDSIGNAL */
  flags_t f_flags;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t [NUM_CORRELATORS-1:0] f_add_i;
  word_t [NUM_CORRELATORS-1:0] f_add_q;
  logic [NUM_CORRELATORS-1:0] f_negate;
  word_t f_sym_add_i;
  word_t f_sym_add_q;
  logic f_sym_carry;
  logic signed [FLL_W-1:0] f_fll_cross;
  logic signed [FLL_W-1:0] f_fll_dot;
  state_t f_base;

  logic w_valid;
  (* keep *) logic w_write;
  logic w_init;
  logic [CHAN_W-1:0] w_channel;
  logic [GEN_W-1:0] w_gen;
  mode_e w_mode;
  wipe_t w_wipe;
  logic [EPOCH_W-1:0] w_end_epoch;
  logic w_last;
  logic w_first;
  logic w_sym_kind;
  logic w_sym_done;
  state_t w_state;
  logic [EPOCHS_W-1:0] w_epochs;

  // Busy channels of the next cycle, registered, so the entry arbitration
  // starts from a flop
  logic [NUM_CHANNELS-1:0] busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        busy_q[c] <= (op_valid && (op_channel == CHAN_W'(c))) ||
            (x_valid && (x_tag.channel == CHAN_W'(c))) ||
            (y_valid && (y_tag.channel == CHAN_W'(c))) ||
            (z_valid && (z_tag.channel == CHAN_W'(c))) ||
            (e_valid && (e_tag.channel == CHAN_W'(c))) ||
            (f_valid && (f_tag.channel == CHAN_W'(c)));
      end
    end
  end

  assign busy = busy_q;

  //--------------------------------------------------------------------------
  // Stage X: the operation waits for the FLL piece products

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_valid <= 1'b0;
    end else begin
      x_valid <= op_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      x_tag <= tag_t'{
          init: op_init,
          channel: op_channel,
          gen: op_gen,
          mode: op_mode,
          epoch: op_epoch,
          last: op_last,
          underrun: op_underrun,
          wipe: op_wipe,
          parity: op_parity
      };
      x_flags <= flags_t'{
          fresh: op_fresh,
          first: op_first,
          lost: op_lost,
          fll_product: op_fll_product,
          sym_kind: op_sym_kind,
          sym_load: op_sym_load,
          sym_done: op_sym_done
      };
      x_sum_i <= op_sum_i;
      x_sum_q <= op_sum_q;
      x_nh_negate <= op_nh_negate;
      x_sec_negate <= op_sec_negate;
    end
  end

  //--------------------------------------------------------------------------
  // Stage Y: the operation waits for the FLL partial products

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      y_valid <= 1'b0;
    end else begin
      y_valid <= x_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (x_valid) begin
      y_tag <= x_tag;
      y_flags <= x_flags;
      y_sum_i <= x_sum_i;
      y_sum_q <= x_sum_q;
      y_nh_negate <= x_nh_negate;
      y_sec_negate <= x_sec_negate;
    end
  end

  //--------------------------------------------------------------------------
  // Stage Z: the operation waits for the FLL full products

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      z_valid <= 1'b0;
    end else begin
      z_valid <= y_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (y_valid) begin
      z_tag <= y_tag;
      z_flags <= y_flags;
      z_sum_i <= y_sum_i;
      z_sum_q <= y_sum_q;
      z_nh_negate <= y_nh_negate;
      z_sec_negate <= y_sec_negate;
    end
  end

  //--------------------------------------------------------------------------
  // Stage E: sums of the FLL terms, wipe signs, base of the add

  logic signed [FLL_W-1:0] e_cross_sum;
  logic signed [FLL_W-1:0] e_dot_sum;
  state_t state_read;
  state_t e_base;
  logic [NUM_CORRELATORS-1:0] e_negate;
  word_t [NUM_CORRELATORS-1:0] e_add_i;
  word_t [NUM_CORRELATORS-1:0] e_add_q;

  lnt_dump_fll #(
      .PROMPT_W(PROMPT_W),
      .TERMS   (FLL_TERMS)
  ) u_fll (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (op_valid && op_fll_product && !op_init),
      .h1_re    (op_h1_re),
      .h1_im    (op_h1_im),
      .h1_re_dot(op_h1_re_dot),
      .h1_im_dot(op_h1_im_dot),
      .h2_re    (op_h2_re),
      .h2_im    (op_h2_im),
      .cross_sum(e_cross_sum),
      .dot_sum  (e_dot_sum)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e_valid <= 1'b0;
    end else begin
      e_valid <= z_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (z_valid) begin
      e_tag <= z_tag;
      e_flags <= z_flags;
      e_sum_i <= z_sum_i;
      e_sum_q <= z_sum_q;
      e_nh_negate <= z_nh_negate;
      e_sec_negate <= z_sec_negate;
    end
  end

  always_comb begin
    e_negate = '0;
    e_negate[CORR_B1I_E] = e_nh_negate;
    e_negate[CORR_B1I_P] = e_nh_negate;
    e_negate[CORR_B1I_L] = e_nh_negate;
    e_negate[CORR_PILOT_P] = e_sec_negate;
    e_negate[CORR_PILOT_E] = e_sec_negate;
    e_negate[CORR_PILOT_L] = e_sec_negate;
    e_negate[CORR_BOC6_P] = e_sec_negate;
  end

  // A wiped sum is added as its ones' complement plus a carry
  always_comb begin
    for (int unsigned k = 0; k < NUM_CORRELATORS; k++) begin
      e_add_i[k] = unsigned'(intg_sum_t'(e_sum_i[k])) ^ {INTG_W{e_negate[k]}};
      e_add_q[k] = unsigned'(intg_sum_t'(e_sum_q[k])) ^ {INTG_W{e_negate[k]}};
    end
  end

  // The state is read a stage early and registered before the add, because
  // the macro's read, its row select and a word add do not fit in one cycle.
  // The channel's previous operation has written back by then, since a
  // channel enters only when none of its operations is in these stages.
  lnt_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(state_t))
  ) u_state (
      .wr_clk   (clk),
      .wr_enable(w_write),
      .wr_addr  (w_channel),
      .wr_data  (w_state),
      .rd_clk   (clk),
      .rd_enable(z_valid && !z_tag.init),
      .rd_addr  (z_tag.channel),
      .rd_data  (state_read)
  );

  // The state is masked to the base of the add here, so the adds of stage F
  // start from flops and not from the fanout of the flags. Symbols run apart
  // from the integration, so they keep their own start.
  always_comb begin
    e_base = '0;
    if (!e_tag.init && !e_flags.fresh) begin
      e_base = state_read;
    end
    e_base.sym_i = '0;
    e_base.sym_q = '0;
    if (!e_tag.init && !e_flags.sym_load) begin
      e_base.sym_i = state_read.sym_i;
      e_base.sym_q = state_read.sym_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f_valid <= 1'b0;
    end else begin
      f_valid <= e_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (e_valid) begin
      f_tag <= e_tag;
      f_flags <= e_flags;
      f_fll_cross <= e_flags.fll_product ? e_cross_sum : FLL_ZERO;
      f_fll_dot <= e_flags.fll_product ? e_dot_sum : FLL_ZERO;
      f_negate <= e_negate;
      f_add_i <= e_add_i;
      f_add_q <= e_add_q;
      f_sym_add_i <= e_flags.sym_kind ? e_add_i[CORR_DATA_P] : e_add_i[CORR_B1I_P];
      f_sym_add_q <= e_flags.sym_kind ? e_add_q[CORR_DATA_P] : e_add_q[CORR_B1I_P];
      f_sym_carry <= e_flags.sym_kind ? e_negate[CORR_DATA_P] : e_negate[CORR_B1I_P];
      f_base <= e_base;
    end
  end

  //--------------------------------------------------------------------------
  // Stage F: accumulation

  state_t f_next;
  logic [EPOCH_W:0] f_span;
  logic [EPOCH_W:0] f_span_wrapped;

  // The carry of a wiped sum enters below the low bit of one two-operand add
  function automatic word_t add_with_carry(word_t base, word_t addend, logic carry);
    return word_t'(({base, 1'b1} + {addend, carry}) >> 1);
  endfunction

  // The FLL sums add in blocks, each block formed with and without a carry in
  // and selected by the carry of the blocks below, so the accumulation holds
  // no carry chain longer than FLL_BLOCK_W + 1 bits
  typedef logic [FLL_BLOCK_W-1:0] fll_block_t;

  function automatic logic signed [FLL_W-1:0] add_fll(logic [FLL_W-1:0] base,
                                                      logic [FLL_W-1:0] addend);
    logic [FLL_W-1:0] sum;
    logic [FLL_BLOCK_W:0] block_sum;
    logic [FLL_BLOCK_W:0] block_sum_carry;
    fll_block_t base_block;
    fll_block_t addend_block;
    logic carry;
    carry = 1'b0;
    for (int unsigned b = 0; b < FLL_BLOCKS; b++) begin
      base_block = base[b*FLL_BLOCK_W+:FLL_BLOCK_W];
      addend_block = addend[b*FLL_BLOCK_W+:FLL_BLOCK_W];
      block_sum = {1'b0, base_block} + {1'b0, addend_block};
      block_sum_carry = (FLL_BLOCK_W + 1)'(({1'b0, base_block, 1'b1} +
                                            {1'b0, addend_block, 1'b1}) >> 1);
      if (carry) begin
        block_sum = block_sum_carry;
      end
      sum[b*FLL_BLOCK_W+:FLL_BLOCK_W] = block_sum[FLL_BLOCK_W-1:0];
      carry = block_sum[FLL_BLOCK_W];
    end
    return signed'(sum);
  endfunction

  always_comb begin
    f_next = '0;
    if (!f_tag.init) begin
      for (int unsigned k = 0; k < NUM_CORRELATORS; k++) begin
        f_next.sum_i[k] =
            signed'(add_with_carry(unsigned'(f_base.sum_i[k]), f_add_i[k], f_negate[k]));
        f_next.sum_q[k] =
            signed'(add_with_carry(unsigned'(f_base.sum_q[k]), f_add_q[k], f_negate[k]));
      end
      f_next.fll_cross = add_fll(unsigned'(f_base.fll_cross), unsigned'(f_fll_cross));
      f_next.fll_dot = add_fll(unsigned'(f_base.fll_dot), unsigned'(f_fll_dot));
      f_next.sym_i = signed'(add_with_carry(unsigned'(f_base.sym_i), f_sym_add_i, f_sym_carry));
      f_next.sym_q = signed'(add_with_carry(unsigned'(f_base.sym_q), f_sym_add_q, f_sym_carry));
      f_next.start_epoch = f_flags.fresh ? f_tag.epoch : f_base.start_epoch;
      f_next.underrun = f_base.underrun || f_tag.underrun;
      f_next.lost = f_base.lost || f_flags.lost;
    end
  end

  // Epochs in the integration, across the frame wrap
  assign f_span = {1'b0, f_tag.epoch} - {1'b0, f_next.start_epoch};
  assign f_span_wrapped = f_span[EPOCH_W] ? f_span + (EPOCH_W + 1)'(EPOCHS_PER_FRAME) : f_span;

  // The state write takes its own kept copy of the valid, so the record
  // pushes and the queue count do not wait on the write enable of every row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
      w_write <= 1'b0;
    end else begin
      w_valid <= f_valid;
      w_write <= f_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (f_valid) begin
      w_init <= f_tag.init;
      w_channel <= f_tag.channel;
      w_gen <= f_tag.gen;
      w_mode <= f_tag.mode;
      w_wipe <= f_tag.wipe;
      w_end_epoch <= next_epoch(f_tag.epoch);
      w_last <= f_tag.last;
      w_first <= f_flags.first;
      w_sym_kind <= f_flags.sym_kind;
      w_sym_done <= f_flags.sym_done;
      w_state <= f_next;
      w_epochs <= (f_span_wrapped >= SPAN_MAX) ? '1 : EPOCHS_W'(f_span_wrapped + 1'b1);
    end
  end

  // The words of the integration are read as its last partial sum leaves
  // the accumulation, so they reach the record in the write-back cycle.
  assign words_read = f_valid && !f_tag.init && f_tag.last;
  assign words_channel = f_tag.channel;
  assign words_parity = f_tag.parity;

  //--------------------------------------------------------------------------
  // Stage W: write-back, records and events

  logic w_psum;
  logic w_sym_en;
  logic [TAG_W-1:0] w_tag;

  // Configuration of the written channel
  always_comb begin
    w_sym_en = 1'b0;
    w_tag = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (w_channel == CHAN_W'(c)) begin
        w_sym_en = chan_cfg[c].sym_en;
        w_tag = chan_cfg[c].tag;
      end
    end
  end

  assign w_psum = w_valid && !w_init;
  assign init_done = w_valid && w_init;

  assign intg_push = w_psum && w_last && !intg_full;
  assign queue_overflow = w_psum && w_last && intg_full;
  assign intg_record = intg_t'{
          channel: w_channel,
          gen: w_gen,
          epoch: w_end_epoch,
          epochs: w_epochs,
          mode: w_mode,
          first: w_first,
          underrun: w_state.underrun,
          lost: w_state.lost,
          wipe: w_wipe,
          in_force: words,
          sum_i: w_state.sum_i,
          sum_q: w_state.sum_q,
          fll_cross: w_state.fll_cross,
          fll_dot: w_state.fll_dot
      };

  assign sym_push = w_psum && w_sym_done && w_sym_en;
  assign sym_record = sym_t'{
          channel: w_channel,
          gen: w_gen,
          epoch: w_end_epoch,
          kind: w_sym_kind,
          tag: w_tag,
          sum_i: w_state.sym_i,
          sum_q: w_state.sym_q
      };

endmodule

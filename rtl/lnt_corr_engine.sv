// One correlator engine: nine complex correlators time-shared by eight channel
// slots. A slot record is wiped off with its B1C and B1I carriers, signed by its
// replica chips and added into the slot's accumulators, which are written four
// cycles after the record arrives. A record with push first hands the slot's
// sums, as they stood before it, to the partial-sum FIFO. A push that finds the
// FIFO full is lost, and the channel's next partial sum carries the lost flag.
module lnt_corr_engine
  import lnt_pkg::*;
#(
    parameter int unsigned ENGINE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic  in_valid,
    input slot_t in_slot,

    output logic  out_valid,
    input  logic  out_ready,
    output psum_t out_psum,

    output logic overflow
);

  localparam int unsigned WIPE_W = SAMPLE_W + 3;
  localparam int unsigned STAGES = 4;
  localparam int unsigned WRITE_STAGE = STAGES - 1;
  localparam int unsigned READ_STAGE = STAGES - 2;
  localparam int unsigned PSUM_DEPTH = 8;

  typedef logic [NUM_CORRELATORS-1:0] corr_bits_t;
  typedef logic signed [WIPE_W-1:0] term_t;

  // B1I E, P, L and noise run on the B1I carrier
  localparam corr_bits_t ON_B1I = 9'b1_0000_0111;

  // Per-sample control, carried beside the wipe-off
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic load;
    logic push;
    logic underrun;
    corr_bits_t active;
  } control_t;

  // Tags of the pushed sum, loaded only on a push
  typedef struct packed {
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    logic half;
    logic last;
    wipe_t wipe;
    logic parity;
  } push_tag_t;

  function automatic acc_t extend(term_t value);
    return acc_t'(value);
  endfunction

  // Input decode
  logic in_take;
  logic b1c_take;
  control_t in_control;
  corr_bits_t in_negate;
  push_tag_t in_tag;

  always_comb begin
    chips_t chips;
    logic   b1i_prompt;
    chips = in_slot.chips;
    b1i_prompt = chips.b1i_active && chips.b1i_p;

    in_take = in_valid && in_slot.active;
    b1c_take = in_take && (chips.pilot_active || chips.data_active);

    in_control.slot = in_slot.slot;
    in_control.load = in_slot.load;
    in_control.push = in_slot.push;
    in_control.underrun = chips.underrun;

    in_control.active[CORR_B1I_E] = chips.b1i_active;
    in_control.active[CORR_B1I_P] = chips.b1i_active;
    in_control.active[CORR_B1I_L] = chips.b1i_active;
    in_control.active[CORR_PILOT_P] = chips.pilot_active;
    in_control.active[CORR_PILOT_E] = chips.pilot_active;
    in_control.active[CORR_PILOT_L] = chips.pilot_active;
    in_control.active[CORR_BOC6_P] = chips.pilot_active;
    in_control.active[CORR_DATA_P] = chips.data_active;
    in_control.active[CORR_NOISE] = 1'b1;

    in_negate[CORR_B1I_E] = chips.b1i_e;
    in_negate[CORR_B1I_P] = chips.b1i_p;
    in_negate[CORR_B1I_L] = chips.b1i_l;
    in_negate[CORR_PILOT_P] = chips.pilot_p ^ in_slot.boc_p;
    in_negate[CORR_PILOT_E] = chips.pilot_e ^ in_slot.boc_e;
    in_negate[CORR_PILOT_L] = chips.pilot_l ^ in_slot.boc_l;
    in_negate[CORR_BOC6_P] = chips.pilot_p ^ in_slot.boc6_p;
    in_negate[CORR_DATA_P] = chips.data_p ^ in_slot.boc_p;
    in_negate[CORR_NOISE] = b1i_prompt ^ in_slot.prbs;

    in_tag.gen = in_slot.gen;
    in_tag.epoch = in_slot.push_epoch;
    in_tag.half = in_slot.push_half;
    in_tag.last = in_slot.push_last;
    in_tag.wipe = in_slot.push_wipe;
    in_tag.parity = in_slot.push_parity;
  end

  // Carrier wipe-off
  term_t b1c_re;
  term_t b1c_im;
  term_t b1i_re;
  term_t b1i_im;

  lnt_corr_wipe #(
      .WIPE_W(WIPE_W)
  ) u_wipe_b1c (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(b1c_take),
      .in_i    (in_slot.i),
      .in_q    (in_slot.q),
      .in_index(in_slot.b1c_carrier),
      .out_re  (b1c_re),
      .out_im  (b1c_im)
  );

  lnt_corr_wipe #(
      .WIPE_W(WIPE_W)
  ) u_wipe_b1i (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_take),
      .in_i    (in_slot.i),
      .in_q    (in_slot.q),
      .in_index(in_slot.b1i_carrier),
      .out_re  (b1i_re),
      .out_im  (b1i_im)
  );

  // Control pipeline
  logic [STAGES-1:0] valid_q;
  control_t [STAGES-1:0] control_q;
  corr_bits_t [READ_STAGE:0] negate_q;
  push_tag_t [STAGES-1:0] tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_take};
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      control_q[0] <= in_control;
      negate_q[0]  <= in_negate;
    end
    for (int unsigned n = 1; n < STAGES; n++) begin
      if (valid_q[n-1]) begin
        control_q[n] <= control_q[n-1];
      end
    end
    for (int unsigned n = 1; n <= READ_STAGE; n++) begin
      if (valid_q[n-1]) begin
        negate_q[n] <= negate_q[n-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_take && in_slot.push) begin
      tag_q[0] <= in_tag;
    end
    for (int unsigned n = 1; n < STAGES; n++) begin
      if (valid_q[n-1] && control_q[n-1].push) begin
        tag_q[n] <= tag_q[n-1];
      end
    end
  end

  // Accumulators
  acc_t [NUM_SLOTS-1:0][NUM_CORRELATORS-1:0] acc_re_q;
  acc_t [NUM_SLOTS-1:0][NUM_CORRELATORS-1:0] acc_im_q;

  // Signed terms and accumulator read
  term_t [NUM_CORRELATORS-1:0] term_re_q;
  term_t [NUM_CORRELATORS-1:0] term_im_q;
  acc_t [NUM_CORRELATORS-1:0] read_re_q;
  acc_t [NUM_CORRELATORS-1:0] read_im_q;

  always_ff @(posedge clk) begin
    term_t y_re;
    term_t y_im;
    for (int unsigned k = 0; k < NUM_CORRELATORS; k++) begin
      y_re = ON_B1I[k] ? b1i_re : b1c_re;
      y_im = ON_B1I[k] ? b1i_im : b1c_im;
      if (valid_q[READ_STAGE] && control_q[READ_STAGE].active[k]) begin
        term_re_q[k] <= negate_q[READ_STAGE][k] ? -y_re : y_re;
        term_im_q[k] <= negate_q[READ_STAGE][k] ? -y_im : y_im;
      end
    end
  end

  // A push needs all nine sums, an add only the active ones
  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < NUM_CORRELATORS; k++) begin
      if (valid_q[READ_STAGE] &&
          (control_q[READ_STAGE].push || (control_q[READ_STAGE].active[k] && !control_q[READ_STAGE].load))) begin
        read_re_q[k] <= acc_re_q[control_q[READ_STAGE].slot][k];
        read_im_q[k] <= acc_im_q[control_q[READ_STAGE].slot][k];
      end
    end
  end

  // Accumulate or load. An inactive correlator loads zero and then holds, which
  // is the same as adding zero without toggling the accumulator.
  control_t write_control;
  corr_bits_t acc_write;
  acc_t [NUM_CORRELATORS-1:0] next_re;
  acc_t [NUM_CORRELATORS-1:0] next_im;

  assign write_control = control_q[WRITE_STAGE];

  always_comb begin
    for (int unsigned k = 0; k < NUM_CORRELATORS; k++) begin
      acc_write[k] = valid_q[WRITE_STAGE] && (write_control.load || write_control.active[k]);
      if (!write_control.active[k]) begin
        next_re[k] = '0;
        next_im[k] = '0;
      end else if (write_control.load) begin
        next_re[k] = extend(term_re_q[k]);
        next_im[k] = extend(term_im_q[k]);
      end else begin
        next_re[k] = read_re_q[k] + extend(term_re_q[k]);
        next_im[k] = read_im_q[k] + extend(term_im_q[k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      for (int unsigned k = 0; k < NUM_CORRELATORS; k++) begin
        if (acc_write[k] && (write_control.slot == SLOT_W'(s))) begin
          acc_re_q[s][k] <= next_re[k];
          acc_im_q[s][k] <= next_im[k];
        end
      end
    end
  end

  // Partial-sum push
  logic push_request;
  logic fifo_ready;
  logic lost_push;
  logic [NUM_SLOTS-1:0] underrun_q;
  logic [NUM_SLOTS-1:0] lost_q;
  psum_t push_entry;

  assign push_request = valid_q[WRITE_STAGE] && write_control.push;
  assign lost_push = push_request && !fifo_ready;

  always_comb begin
    push_entry.channel = {ENGINE[ENGINE_W-1:0], write_control.slot};
    push_entry.gen = tag_q[WRITE_STAGE].gen;
    push_entry.epoch = tag_q[WRITE_STAGE].epoch;
    push_entry.half = tag_q[WRITE_STAGE].half;
    push_entry.last = tag_q[WRITE_STAGE].last;
    push_entry.underrun = underrun_q[write_control.slot];
    push_entry.lost = lost_q[write_control.slot];
    push_entry.wipe = tag_q[WRITE_STAGE].wipe;
    push_entry.parity = tag_q[WRITE_STAGE].parity;
    push_entry.sum_i = read_re_q;
    push_entry.sum_q = read_im_q;
  end

  // Half-epoch flags of each slot. The underrun of the loading sample belongs
  // to the new half-epoch. A lost push is remembered until a later push of the
  // slot gets into the FIFO, and a start sample (load without push) forgets it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      underrun_q <= '0;
      lost_q <= '0;
      overflow <= 1'b0;
    end else begin
      overflow <= lost_push;
      if (valid_q[WRITE_STAGE]) begin
        underrun_q[write_control.slot] <= write_control.underrun ||
            (underrun_q[write_control.slot] && !write_control.load);
        if (write_control.push) begin
          lost_q[write_control.slot] <= !fifo_ready;
        end else if (write_control.load) begin
          lost_q[write_control.slot] <= 1'b0;
        end
      end
    end
  end

  lnt_corr_fifo #(
      .WIDTH($bits(psum_t)),
      .DEPTH(PSUM_DEPTH)
  ) u_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(push_request),
      .wr_ready(fifo_ready),
      .wr_data (push_entry),
      .rd_valid(out_valid),
      .rd_ready(out_ready),
      .rd_data (out_psum)
  );

endmodule

// One NCO lane, serving the eight slots of one correlator engine. The contexts
// sit in 1R1W arrays. The context of slot s is read in cycle s of the round,
// reaches stage 1 from the registered read port, is advanced by one sample over
// three stages and is written back in cycle s+3, so the write port is free in
// cycles 1 and 2 and the read port in cycles 8 and 9. Stage 1 also decides the
// dump, reads the slot's pending shadow there, writes the words of a closing
// push into the words array and sends the slot record on.
// Stage 1 works on the word as read, and a word that is not known is replaced
// by zero only where the stage's results are registered.
module lnt_nco_lane
  import lnt_pkg::*;
  import lnt_nco_pkg::*;
#(
    parameter int unsigned ENGINE = 0
) (
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic                       rd_valid,
    input logic        [  SLOT_W-1:0] rd_slot,
    input logic signed [SAMPLE_W-1:0] sample_i,
    input logic signed [SAMPLE_W-1:0] sample_q,
    input logic        [ INDEX_W-1:0] sample_index,
    input logic                       round_latch,

    // Run state of the lane's channels
    input  logic [NUM_SLOTS-1:0][  GEN_W-1:0] gen,
    input  logic [NUM_SLOTS-1:0]              running,
    input  logic [NUM_SLOTS-1:0]              armed,
    input  logic [NUM_SLOTS-1:0][INDEX_W-1:0] start_index,
    output logic                              started_valid,
    output logic [   SLOT_W-1:0]              started_slot,

    // Taken at a dump, or at the start sample for the phases
    input  logic    [NUM_SLOTS-1:0][EPOCHS_W-1:0] epochs,
    input  logic    [NUM_SLOTS-1:0]               single_epoch,
    input  logic    [NUM_SLOTS-1:0]               pilot_confirmed,
    input  wipe_t   [NUM_SLOTS-1:0]               phase,
    input  shadow_t [NUM_SLOTS-1:0]               pending,
    input  fields_t [NUM_SLOTS-1:0]               pending_fields,
    output logic                                  dump_valid,
    output logic    [   SLOT_W-1:0]               dump_slot,
    output logic    [  EPOCH_W-1:0]               dump_epoch,

    // Host port of the context array, served in free cycles
    input  logic                  host_rd_en,
    input  logic     [SLOT_W-1:0] host_rd_slot,
    output logic                  host_rd_grant,
    output context_t              host_rd_data,
    input  logic                  host_wr_en,
    input  logic     [SLOT_W-1:0] host_wr_slot,
    input  context_t              host_wr_data,
    output logic                  host_wr_grant,

    // Write-back
    output logic              wb_write,
    output logic [SLOT_W-1:0] wb_slot,
    output logic              wb_slewing,

    // Epoch latch bank
    output logic                latch_valid,
    output logic   [SLOT_W-1:0] latch_slot,
    output latch_t              latch_data,

    // Words of a closing push, written into the lane's array
    output logic              words_write,
    output logic [SLOT_W-1:0] words_slot,
    output logic              words_parity,
    output force_t            words_data,

    // Slot record
    output logic  slot_valid,
    output slot_t slot_record
);

  localparam logic [CHAN_W-1:0] FIRST_CHANNEL = CHAN_W'(ENGINE * NUM_SLOTS);
  localparam int unsigned CARRIER_SUM_W = PHASE_W - DITHER_SHIFT;
  localparam int unsigned CARRIER_LOW_W = CARRIER_SUM_W - CARRIER_IDX_W;
  localparam int unsigned CORRECTION_W = 5;
  localparam int unsigned CORRECTION_PART_W = 6;
  localparam int unsigned CORRECTION_MSB = CARRIER_SUM_W - 3;
  localparam int unsigned CORRECTION_SHIFT = 19 - DITHER_SHIFT;
  localparam int unsigned B1I_OFFSET_W = FRAC_W - SPACING_B1I_LSB;
  localparam int unsigned B1C_OFFSET_W = FRAC_W - SPACING_B1C_LSB;
  localparam int unsigned BOC6_W = FRAC_W + 3;

  // Cycle counts one below and up to two above, worked out a stage ahead of
  // the carrier update, which moves the count by -1 to +2
  typedef struct packed {
    logic [CYCLES_W-1:0] down;
    logic [CYCLES_W-1:0] up;
    logic [CYCLES_W-1:0] up_two;
  } cycles_next_t;

  function automatic cycles_next_t cycles_around(logic [CYCLES_W-1:0] cycles);
    cycles_next_t next;
    next.down = cycles - 1'b1;
    next.up = cycles + 1'b1;
    next.up_two = cycles + {{(CYCLES_W - 2) {1'b0}}, 2'd2};
    return next;
  endfunction

  // The count after one sample, from the sign of the word, the carry of the
  // phase sum and the carry of a half-cycle step
  function automatic logic [CYCLES_W-1:0] cycles_after(logic [CYCLES_W-1:0] cycles,
                                                       cycles_next_t next, logic negative,
                                                       logic carry, logic step_carry);
    logic [2:0] moves;
    moves = {negative, carry, step_carry};
    case (moves)
      3'b000, 3'b101, 3'b110: return cycles;
      3'b100: return next.down;
      3'b111, 3'b010, 3'b001: return next.up;
      default: return next.up_two;
    endcase
  endfunction

  // Carry out of a code NCO sum by a prefix tree. The dump decision hangs on
  // it, and synthesis would take it from the end of a ripple chain.
  function automatic logic carry_out(logic [FRAC_W-1:0] a, logic [FRAC_W-1:0] b);
    logic [FRAC_W-1:0] carry_made;
    logic [FRAC_W-1:0] carry_passed;
    carry_made   = a & b;
    carry_passed = a | b;
    for (int level = 0; level < $clog2(FRAC_W); level++) begin
      for (int bit_index = FRAC_W - 1; bit_index >= (1 << level); bit_index--) begin
        carry_made[bit_index] = carry_made[bit_index] ||
            (carry_passed[bit_index] && carry_made[bit_index-(1<<level)]);
        carry_passed[bit_index] = carry_passed[bit_index] && carry_passed[bit_index-(1<<level)];
      end
    end
    return carry_made[FRAC_W-1];
  endfunction

  // We split the contexts across arrays of at most 4,096 bits, which the RAM
  // wrapper builds from flops. A single array of eight words would take
  // eleven 128-word register-file macros and use eight words of each.
  localparam int unsigned CONTEXT_W = $bits(context_t);
  localparam int unsigned PART_BITS = 4096;
  localparam int unsigned CONTEXT_PARTS = (NUM_SLOTS * CONTEXT_W + PART_BITS - 1) / PART_BITS;
  localparam int unsigned PART_W = (CONTEXT_W + CONTEXT_PARTS - 1) / CONTEXT_PARTS;

  // Context array
  logic ram_wr_enable;
  logic [SLOT_W-1:0] ram_wr_addr;
  logic [CONTEXT_W-1:0] ram_wr_data;
  logic ram_rd_enable;
  logic [SLOT_W-1:0] ram_rd_addr;
  logic [CONTEXT_W-1:0] ram_rd_data;
  logic wb_select_q;
  logic host_read;
  logic host_read_q;
  logic [NUM_SLOTS-1:0] written_q;
  logic read_known_q;
  logic collided_q;

  // Stage 1, the context as read
  logic s1_valid_q;
  context_t s1_context;
  logic [SLOT_W-1:0] s1_slot_q;
  logic [GEN_W-1:0] s1_gen_q;
  logic s1_running_q;
  logic s1_start_q;
  logic s1_latch_q;

  logic s1_alive;
  logic [FRAC_W-1:0] frac_sum;
  logic code_carry;
  logic half_end;
  logic epoch_end;
  logic dump;
  logic [PHASE_W:0] b1c_phase_sum;
  logic [PHASE_W:0] b1i_phase_sum;
  cycles_next_t b1c_cycles_next;
  cycles_next_t b1i_cycles_next;
  logic [TICK_W-1:0] ticks_last;
  logic [TICK_W-1:0] tick_up;
  logic [TICK_W-1:0] tick_down;
  logic [EPOCH_TICK_W-1:0] epoch_tick_up;
  logic [EPOCH_TICK_W-1:0] epoch_tick_down;
  wipe_t wipe_now;

  // Replica positions of the record
  logic [CARRIER_IDX_W-1:0] b1c_carrier;
  logic [CARRIER_IDX_W-1:0] b1i_carrier;
  logic [B1I_OFFSET_W:0] b1i_early_sum;
  logic [B1C_OFFSET_W:0] b1c_early_sum;
  logic b1i_late_borrow;
  logic b1c_late_borrow;
  logic [TICK_W-1:0] b1c_tick_e;
  logic [TICK_W-1:0] b1c_tick_l;
  logic [BOC6_W-1:0] boc6_sum;
  slot_t record;
  logic closing;
  logic [NUM_SLOTS-1:0] parity_q;

  // Stage 2, the update
  logic s2_valid_q;
  context_t s2_q;
  logic [SLOT_W-1:0] s2_slot_q;
  logic [GEN_W-1:0] s2_gen_q;
  logic s2_alive_q;
  logic s2_latch_q;
  logic s2_carry_q;
  logic s2_half_end_q;
  logic s2_epoch_end_q;
  logic s2_dump_q;
  logic [FRAC_W-1:0] s2_frac_q;
  logic [PHASE_W:0] s2_b1c_sum_q;
  logic [PHASE_W:0] s2_b1i_sum_q;
  cycles_next_t s2_b1c_cycles_q;
  cycles_next_t s2_b1i_cycles_q;
  logic [TICK_W-1:0] s2_tick_up_q;
  logic [EPOCH_TICK_W-1:0] s2_epoch_tick_up_q;
  wipe_t s2_wipe_now_q;
  wipe_t s2_phase_q;
  shadow_t s2_shadow_q;
  fields_t s2_fields_q;
  logic [EPOCHS_W-1:0] s2_epochs_q;
  logic s2_single_epoch_q;
  logic s2_pilot_confirmed_q;

  context_t update;
  logic step_b1c;
  logic step_b1i;
  logic [PHASE_W-1:0] code_delay;
  logic [PHASE_W-1:0] phase_gap;

  // Stage 3, wrap-up and write-back
  logic s3_valid_q;
  context_t s3_q;
  logic [SLOT_W-1:0] s3_slot_q;
  logic [GEN_W-1:0] s3_gen_q;
  logic s3_alive_q;
  logic s3_latch_q;
  logic s3_epoch_end_q;
  logic s3_dump_q;
  logic [PHASE_W-1:0] s3_code_delay_q;
  logic [PHASE_W-1:0] s3_phase_gap_q;

  context_t write_back;
  logic s3_alive;
  logic [EPOCH_MOD_W-1:0] epoch_mod_next;

  // Context array. The write-back owns the write port, and the host takes the
  // cycles it leaves. The data select has a register of its own, so the read
  // checks below do not sit behind its buffer tree.
  assign host_wr_grant = host_wr_en && !s3_valid_q;
  assign ram_wr_enable = s3_alive || host_wr_grant;
  assign ram_wr_addr = s3_valid_q ? s3_slot_q : host_wr_slot;
  assign ram_wr_data = wb_select_q ? write_back : host_wr_data;

  // The host reads in every cycle the slots leave free until a read comes
  // back clean, so the read port never waits for the write side.
  assign host_read = host_rd_en && !rd_valid && !host_rd_grant;
  assign ram_rd_enable = rd_valid || host_read;
  assign ram_rd_addr = rd_valid ? rd_slot : host_rd_slot;

  for (genvar p = 0; p < CONTEXT_PARTS; p++) begin : g_part
    localparam int unsigned LSB = p * PART_W;
    localparam int unsigned WIDTH = (LSB + PART_W > CONTEXT_W) ? CONTEXT_W - LSB : PART_W;

    lnt_ram_1r1w #(
        .DEPTH(NUM_SLOTS),
        .WIDTH(WIDTH)
    ) u_contexts (
        .wr_clk(clk),
        .wr_enable(ram_wr_enable),
        .wr_addr(ram_wr_addr),
        .wr_data(ram_wr_data[LSB+:WIDTH]),
        .rd_clk(clk),
        .rd_enable(ram_rd_enable),
        .rd_addr(ram_rd_addr),
        .rd_data(ram_rd_data[LSB+:WIDTH])
    );
  end

  // The array has no reset, and a start write is the first write of a slot. A
  // slot never written, a collided read and a cycle without a read all count
  // as the zero context, as the slot did out of reset, so nothing unknown
  // leaves the lane. A read of the word being written in the same cycle
  // returns undefined data, and the host learns of it a cycle later from the
  // registered compare. A slot read can only meet a start write of its own
  // slot, which advances the generation and so drops it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
      read_known_q <= 1'b0;
      collided_q <= 1'b0;
      host_read_q <= 1'b0;
      wb_select_q <= 1'b0;
    end else begin
      if (host_wr_grant) begin
        written_q[host_wr_slot] <= 1'b1;
      end
      read_known_q <= ram_rd_enable && written_q[ram_rd_addr] &&
          !(ram_wr_enable && (ram_wr_addr == ram_rd_addr));
      collided_q <= ram_wr_enable && (ram_wr_addr == ram_rd_addr);
      host_read_q <= host_read;
      wb_select_q <= s2_valid_q && s2_alive_q;
    end
  end

  // Host read data comes with the grant, a cycle after the read
  assign host_rd_grant = host_read_q && !collided_q;
  assign host_rd_data  = read_known_q ? context_t'(ram_rd_data) : '0;

  // Stage 0, read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      s1_slot_q <= rd_slot;
      s1_gen_q <= gen[rd_slot];
      s1_running_q <= running[rd_slot];
      s1_start_q <= armed[rd_slot] && (start_index[rd_slot] == sample_index);
      s1_latch_q <= round_latch;
    end
  end

  // Stage 1. A stop or restart since the read drops the slot.
  assign s1_context = context_t'(ram_rd_data);
  assign s1_alive = s1_valid_q && (s1_running_q || s1_start_q) && (gen[s1_slot_q] == s1_gen_q);
  assign started_valid = s1_alive && s1_start_q;
  assign started_slot = s1_slot_q;

  // Code NCO carry and epoch detection
  assign frac_sum = s1_context.frac + s1_context.code_rate;
  assign code_carry = carry_out(s1_context.frac, s1_context.code_rate);
  assign half_end = code_carry &&
      ((s1_context.epoch_tick == HALF_TICK_LAST) || (s1_context.epoch_tick == EPOCH_TICK_LAST));
  assign epoch_end = code_carry && (s1_context.epoch_tick == EPOCH_TICK_LAST);
  assign dump = s1_alive && epoch_end && s1_context.end_next;

  assign dump_valid = dump;
  assign dump_slot = s1_slot_q;
  // Epoch count after the dump, which is the tag of the closing integration
  // and of the loop updates computed from it
  assign dump_epoch = (s1_context.epoch == EPOCH_LAST) ? '0 : s1_context.epoch + 1'b1;

  // Carrier phase, low words
  assign b1c_phase_sum = {1'b0, s1_context.b1c.phase} + {1'b0, s1_context.b1c.freq};
  assign b1i_phase_sum = {1'b0, s1_context.b1i.phase} + {1'b0, s1_context.b1i.freq};
  assign b1c_cycles_next = cycles_around(s1_context.b1c.cycles);
  assign b1i_cycles_next = cycles_around(s1_context.b1i.cycles);

  // Tick neighbours, for the update and the E and L positions
  assign ticks_last = code_ticks_last(s1_context.mode);
  assign tick_up = (s1_context.tick == ticks_last) ? '0 : s1_context.tick + 1'b1;
  assign tick_down = (s1_context.tick == '0) ? ticks_last : s1_context.tick - 1'b1;
  assign epoch_tick_up = (s1_context.epoch_tick == EPOCH_TICK_LAST) ? '0 :
      s1_context.epoch_tick + 1'b1;
  assign epoch_tick_down = (s1_context.epoch_tick == '0) ? EPOCH_TICK_LAST :
      s1_context.epoch_tick - 1'b1;

  // The written phases go into force at the start sample
  assign wipe_now = s1_start_q ? phase[s1_slot_q] : s1_context.wipe;

  // Phase correction of the carrier index, in units of 2^19 by phase bits 29:24.
  // It moves the dithered mean of a parked carrier onto the phase in every 1/256
  // cycle, where the table's pair means alone leave up to 0.002 cycle. The
  // values come from the carrier search of make carrier-study.
  typedef logic signed [CORRECTION_W-1:0] correction_t;

  function automatic correction_t carrier_correction(logic [CORRECTION_PART_W-1:0] part);
    case (part)
      6'd7: return 5'sd13;
      6'd6: return 5'sd12;
      6'd34, 6'd35: return 5'sd11;
      6'd27, 6'd59: return 5'sd10;
      6'd26, 6'd28, 6'd36, 6'd58, 6'd60: return 5'sd9;
      6'd5, 6'd8, 6'd29, 6'd33, 6'd61: return 5'sd8;
      6'd4, 6'd25, 6'd57: return 5'sd6;
      6'd30, 6'd37, 6'd62: return 5'sd5;
      6'd3: return 5'sd3;
      6'd24, 6'd32, 6'd56: return 5'sd2;
      6'd1, 6'd38, 6'd46: return 5'sd0;
      6'd0, 6'd16, 6'd45, 6'd48: return -5'sd1;
      6'd15: return -5'sd2;
      6'd23, 6'd44, 6'd55: return -5'sd3;
      6'd10, 6'd17, 6'd49: return -5'sd5;
      6'd22, 6'd43, 6'd54: return -5'sd6;
      6'd18, 6'd50: return -5'sd7;
      6'd14, 6'd39, 6'd42: return -5'sd8;
      6'd11, 6'd19, 6'd21, 6'd51, 6'd53: return -5'sd9;
      6'd20, 6'd52: return -5'sd10;
      6'd12, 6'd13: return -5'sd11;
      6'd41: return -5'sd12;
      6'd40: return -5'sd13;
      default: return 5'sd1;
    endcase
  endfunction

  function automatic logic [CARRIER_SUM_W-1:0] correction_offset(
      logic [CORRECTION_PART_W-1:0] part);
    correction_t correction;
    correction = carrier_correction(part);
    return unsigned'(CARRIER_SUM_W'(correction)) << CORRECTION_SHIFT;
  endfunction

  function automatic logic [CARRIER_IDX_W-1:0] carrier_index(logic [CARRIER_SUM_W-1:0] phase_high,
                                                             logic [DITHER_W-1:0] dither);
    logic [CARRIER_SUM_W-1:0] offset;
    offset = correction_offset(phase_high[CORRECTION_MSB-:CORRECTION_PART_W]);
    return CARRIER_IDX_W'((phase_high + CARRIER_SUM_W'(dither) + offset) >> CARRIER_LOW_W);
  endfunction

  // Carrier table index with the shared dither
  assign b1c_carrier = carrier_index(
      s1_context.b1c.phase[PHASE_W-1:DITHER_SHIFT], s1_context.dither
  );
  assign b1i_carrier = carrier_index(
      s1_context.b1i.phase[PHASE_W-1:DITHER_SHIFT], s1_context.dither
  );

  // E and L offsets only touch the top bits of the fraction, so the carry and
  // borrow come from those bits alone
  assign b1i_early_sum = {1'b0, s1_context.frac[FRAC_W-1-:B1I_OFFSET_W]} +
      (B1I_OFFSET_W + 1)'(s1_context.spacing_b1i);
  assign b1i_late_borrow = (B1I_OFFSET_W + 1)'(s1_context.frac[FRAC_W-1-:B1I_OFFSET_W]) <
      (B1I_OFFSET_W + 1)'(s1_context.spacing_b1i);
  assign b1c_early_sum = {1'b0, s1_context.frac[FRAC_W-1-:B1C_OFFSET_W]} + s1_context.spacing_b1c;
  assign b1c_late_borrow = SPACING_W'(s1_context.frac[FRAC_W-1-:B1C_OFFSET_W]) <
      s1_context.spacing_b1c;
  assign b1c_tick_e = b1c_early_sum[B1C_OFFSET_W] ? tick_up : s1_context.tick;
  assign b1c_tick_l = b1c_late_borrow ? tick_down : s1_context.tick;

  // BOC(6,1) sign from floor(6 f / 2^32)
  assign boc6_sum = {1'b0, s1_context.frac, 2'b0} + {2'b0, s1_context.frac, 1'b0};

  always_comb begin
    record = '0;
    record.channel = FIRST_CHANNEL + CHAN_W'(s1_slot_q);
    record.slot = s1_slot_q;
    record.gen = s1_gen_q;
    record.active = s1_alive;
    record.load = s1_alive && s1_start_q;
    record.i = sample_i;
    record.q = sample_q;

    // Fields of the context, left at zero for a word not known
    if (read_known_q) begin
      record.mode = s1_context.mode;
      record.load = s1_alive && (s1_start_q || s1_context.push.due);
      record.push = s1_alive && !s1_start_q && s1_context.push.due;
      record.push_last = s1_context.push.last;
      record.push_half = s1_context.push.half;
      record.push_epoch = s1_context.push.epoch;
      record.push_wipe = s1_context.push.wipe;
      record.b1c_carrier = b1c_carrier;
      record.b1i_carrier = b1i_carrier;
      record.b1i_chip_e = b1i_early_sum[B1I_OFFSET_W] ? epoch_tick_up : s1_context.epoch_tick;
      record.b1i_chip_p = s1_context.epoch_tick;
      record.b1i_chip_l = b1i_late_borrow ? epoch_tick_down : s1_context.epoch_tick;
      record.b1c_chip_e = b1c_tick_e[TICK_W-1:1];
      record.b1c_chip_p = s1_context.tick[TICK_W-1:1];
      record.b1c_chip_l = b1c_tick_l[TICK_W-1:1];
      record.boc_e = b1c_tick_e[0];
      record.boc_p = s1_context.tick[0];
      record.boc_l = b1c_tick_l[0];
      record.boc6_p = boc6_sum[FRAC_W];
      record.prbs = s1_context.prbs[0];
    end

    if (closing) begin
      record.push_parity = parity_q[s1_slot_q];
    end
  end

  // Words of the closing push, kept in the lane's array rather than sent
  // with the record. The context already holds the words and length that the
  // closing dump put in force.
  assign closing = s1_alive && read_known_q && !s1_start_q && s1_context.push.due &&
      s1_context.push.last;

  assign words_write = closing;
  assign words_slot = s1_slot_q;
  assign words_parity = parity_q[s1_slot_q];

  always_comb begin
    words_data = '0;
    words_data.b1c_freq = s1_context.push.b1c_freq;
    words_data.b1i_freq = s1_context.push.b1i_freq;
    words_data.code_freq = s1_context.push.code_freq;
    words_data.slew_rate = signed'(s1_context.push.applied.slew_rate);
    words_data.slew_count = s1_context.push.applied.slew_count;
    words_data.step_b1c = s1_context.push.applied.step_b1c;
    words_data.step_b1i = s1_context.push.applied.step_b1i;
    words_data.next_b1c_freq = s1_context.b1c.freq;
    words_data.next_b1i_freq = s1_context.b1i.freq;
    words_data.next_epochs = s1_context.epochs_cur;
    words_data.delay_resid = signed'(s1_context.push.delay_resid);
  end

  // Parity of each slot's next close. A start leaves it as it is, so the
  // first close after a restart never takes the row of the close before it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_q <= '0;
    end else if (closing) begin
      parity_q[s1_slot_q] <= !parity_q[s1_slot_q];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid  <= 1'b0;
      slot_record <= '0;
    end else begin
      slot_valid <= s1_valid_q;
      if (s1_valid_q) begin
        slot_record <= record;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  // A word not known goes on as the zero context. The neighbours of the
  // tick and cycle counts are only used with a carry, so they need no zeroing.
  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_q <= read_known_q ? s1_context : '0;
      s2_slot_q <= s1_slot_q;
      s2_gen_q <= s1_gen_q;
      s2_alive_q <= s1_alive;
      s2_latch_q <= s1_latch_q;
      s2_carry_q <= read_known_q && code_carry;
      s2_half_end_q <= read_known_q && half_end;
      s2_epoch_end_q <= read_known_q && epoch_end;
      s2_dump_q <= dump;
      s2_frac_q <= read_known_q ? frac_sum : '0;
      s2_b1c_sum_q <= read_known_q ? b1c_phase_sum : '0;
      s2_b1i_sum_q <= read_known_q ? b1i_phase_sum : '0;
      s2_b1c_cycles_q <= b1c_cycles_next;
      s2_b1i_cycles_q <= b1i_cycles_next;
      s2_tick_up_q <= tick_up;
      s2_epoch_tick_up_q <= epoch_tick_up;
      s2_wipe_now_q <= (read_known_q || s1_start_q) ? wipe_now : '0;
      s2_phase_q <= phase[s1_slot_q];
      s2_shadow_q <= pending[s1_slot_q];
      s2_fields_q <= dump ? pending_fields[s1_slot_q] : '0;
      s2_epochs_q <= epochs[s1_slot_q];
      s2_single_epoch_q <= single_epoch[s1_slot_q];
      s2_pilot_confirmed_q <= pilot_confirmed[s1_slot_q];
    end
  end

  // Stage 2, the update and the dump
  assign step_b1c   = s2_fields_q[FIELD_STEP] && s2_shadow_q.step[STEP_B1C];
  assign step_b1i   = s2_fields_q[FIELD_STEP] && s2_shadow_q.step[STEP_B1I];

  // Delay residual of the context after the dump sample, 14 f - 2 (Phi_C - Phi_I) + 2^31,
  // as 14 f and Phi_C - Phi_I here and their difference in stage 3. The closing
  // push of the next sample only reads it, since its stage has no time for the
  // carry chains after the read. A half-cycle step applied at the dump drops
  // out, since twice 2^31 is 0 modulo 2^32.
  assign code_delay = (s2_frac_q << 4) - (s2_frac_q << 1);
  assign phase_gap  = s2_b1c_sum_q[PHASE_W-1:0] - s2_b1i_sum_q[PHASE_W-1:0];

  always_comb begin
    update = s2_q;

    // Carriers. A half-cycle step from a phase of half a cycle or more
    // carries into the cycle count.
    update.b1c.cycles = cycles_after(
      s2_q.b1c.cycles,
      s2_b1c_cycles_q,
      s2_q.b1c.freq[FREQ_W-1],
      s2_b1c_sum_q[PHASE_W],
      step_b1c && s2_b1c_sum_q[PHASE_W-1]
    );
    update.b1c.phase = s2_b1c_sum_q[PHASE_W-1:0] ^ {step_b1c, {(PHASE_W - 1) {1'b0}}};
    update.b1i.cycles = cycles_after(
      s2_q.b1i.cycles,
      s2_b1i_cycles_q,
      s2_q.b1i.freq[FREQ_W-1],
      s2_b1i_sum_q[PHASE_W],
      step_b1i && s2_b1i_sum_q[PHASE_W-1]
    );
    update.b1i.phase = s2_b1i_sum_q[PHASE_W-1:0] ^ {step_b1i, {(PHASE_W - 1) {1'b0}}};

    // Code NCO
    update.frac = s2_frac_q;
    if (s2_carry_q) begin
      update.tick = s2_tick_up_q;
      update.epoch_tick = s2_epoch_tick_up_q;
      update.prbs = (s2_q.prbs >> 1) ^ (s2_q.prbs[0] ? PRBS_TAPS : '0);
    end
    if (s2_q.slew_count != '0) begin
      update.slew_count = s2_q.slew_count - 1'b1;
    end
    update.dither = (s2_q.dither >> 1) ^ (s2_q.dither[0] ? DITHER_TAPS : '0);

    // Epoch count and its residue modulo 20
    if (s2_epoch_end_q) begin
      update.epoch = (s2_q.epoch == EPOCH_LAST) ? '0 : s2_q.epoch + 1'b1;
      update.epoch_mod = (s2_q.epoch_mod == EPOCH_MOD_LAST) ? '0 : s2_q.epoch_mod + 1'b1;
      update.epochs_done = s2_q.epochs_done + 1'b1;
    end

    // The half-epoch that ends here is pushed with the next sample
    update.push.due = s2_half_end_q;
    update.push.epoch = s2_q.epoch;
    update.push.half = s2_epoch_end_q;
    update.push.last = s2_dump_q;
    update.push.wipe = s2_wipe_now_q;
    update.wipe = s2_wipe_now_q;

    // New words, slew, length and phases take over from the next sample. The
    // words and applied set of the integration that ends go with its push.
    if (s2_dump_q) begin
      update.push.b1c_freq = s2_q.b1c.freq;
      update.push.b1i_freq = s2_q.b1i.freq;
      update.push.code_freq = s2_q.code_freq;
      update.push.applied = s2_q.applied;
      update.applied.slew_rate = s2_fields_q[FIELD_SLEW] ? s2_shadow_q.slew_rate : '0;
      update.applied.slew_count = s2_fields_q[FIELD_SLEW] ? s2_shadow_q.slew_count : '0;
      update.applied.step_b1c = step_b1c;
      update.applied.step_b1i = step_b1i;
      if (s2_fields_q[FIELD_B1C_FREQ]) begin
        update.b1c.freq = s2_shadow_q.b1c_freq;
      end
      if (s2_fields_q[FIELD_B1I_FREQ]) begin
        update.b1i.freq = s2_shadow_q.b1i_freq;
      end
      if (s2_fields_q[FIELD_CODE_FREQ]) begin
        update.code_freq = s2_shadow_q.code_freq;
      end
      if (s2_fields_q[FIELD_SLEW]) begin
        update.slew_rate  = s2_shadow_q.slew_rate;
        update.slew_count = s2_shadow_q.slew_count;
      end
      update.epochs_done = '0;
      update.epochs_cur = epochs_allowed(s2_q.mode, s2_epochs_q, s2_phase_q.nh_valid,
                                         s2_pilot_confirmed_q, s2_single_epoch_q);
      update.wipe = s2_phase_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_q <= update;
      s3_slot_q <= s2_slot_q;
      s3_gen_q <= s2_gen_q;
      s3_alive_q <= s2_alive_q;
      s3_latch_q <= s2_latch_q;
      s3_epoch_end_q <= s2_epoch_end_q;
      s3_dump_q <= s2_dump_q;
      s3_code_delay_q <= code_delay;
      s3_phase_gap_q <= phase_gap;
    end
  end

  // Stage 3, effective code rate, delay residual and the next integration end
  assign epoch_mod_next = (s3_q.epoch_mod == EPOCH_MOD_LAST) ? '0 : s3_q.epoch_mod + 1'b1;

  always_comb begin
    write_back = s3_q;
    write_back.code_rate = s3_q.code_freq + ((s3_q.slew_count != '0) ? s3_q.slew_rate : '0);
    if (s3_dump_q) begin
      write_back.push.delay_resid = (s3_code_delay_q - (s3_phase_gap_q << 1)) ^
          {1'b1, {(PHASE_W - 1) {1'b0}}};
    end
    if (s3_epoch_end_q) begin
      write_back.end_next = (s3_q.epochs_done + 1'b1 >= s3_q.epochs_cur) || on_grid(
          s3_q.mode, s3_q.wipe.nh_valid, s3_q.wipe.nh_offset, s3_q.epochs_cur, epoch_mod_next);
    end
  end

  assign s3_alive = s3_valid_q && s3_alive_q && (gen[s3_slot_q] == s3_gen_q);

  assign wb_write = s3_alive;
  assign wb_slot = s3_slot_q;
  assign wb_slewing = write_back.slew_count != '0;

  // Epoch latch, the context as written back
  assign latch_valid = s3_valid_q && s3_latch_q;
  assign latch_slot = s3_slot_q;

  always_comb begin
    latch_data = '0;
    latch_data.active = s3_alive;
    latch_data.gen = s3_gen_q;
    latch_data.b1c_phase = write_back.b1c.phase;
    latch_data.b1c_cycles = write_back.b1c.cycles;
    latch_data.b1c_freq = write_back.b1c.freq;
    latch_data.b1i_phase = write_back.b1i.phase;
    latch_data.b1i_cycles = write_back.b1i.cycles;
    latch_data.b1i_freq = write_back.b1i.freq;
    latch_data.code_frac = write_back.frac;
    latch_data.code_tick = write_back.tick;
    latch_data.code_freq = write_back.code_freq;
    latch_data.epoch = write_back.epoch;
  end

endmodule

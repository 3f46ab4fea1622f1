// Assertions on one NCO lane. Every write-back is the context read two
// stages earlier advanced by exactly one sample, words, slews and steps
// change only at the slot's dump, and a closing push writes the words of
// the integration it closes. A live slot never reads an unwritten or collided
// word of the context RAM, and nothing unknown leaves the lane.
module lnt_nco_lane_chk
  import lnt_pkg::*;
  import lnt_nco_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_SLOTS-1:0][GEN_W-1:0] gen,

    // Context RAM ports
    input logic                  ram_wr_enable,
    input logic     [SLOT_W-1:0] ram_wr_addr,
    input context_t              ram_wr_data,
    input logic                  wb_select,
    input logic                  ram_rd_enable,
    input logic     [SLOT_W-1:0] ram_rd_addr,
    input logic                  read_known,

    // Stage 1
    input logic                     s1_valid,
    input logic                     s1_alive,
    input logic     [   SLOT_W-1:0] s1_slot,
    input logic     [    GEN_W-1:0] s1_gen,
    input logic                     s1_start,
    input context_t                 s1_context,
    input logic                     dump,
    input logic     [  EPOCH_W-1:0] dump_epoch,
    input shadow_t  [NUM_SLOTS-1:0] pending,
    input fields_t  [NUM_SLOTS-1:0] pending_fields,

    // Stage 3
    input logic                  s3_valid,
    input logic                  s3_alive,
    input logic     [SLOT_W-1:0] s3_slot,
    input context_t              write_back,

    // Host port
    input logic                  host_wr_en,
    input logic                  host_wr_grant,
    input logic                  host_rd_en,
    input logic     [SLOT_W-1:0] host_rd_slot,
    input logic                  host_rd_grant,
    input context_t              host_rd_data,
    input logic                  rd_valid,

    // Epoch latch
    input logic   latch_valid,
    input latch_t latch_data,

    // Words of a closing push
    input logic              words_write,
    input logic [SLOT_W-1:0] words_slot,
    input logic              words_parity,
    input force_t            words_data,

    // Slot record
    input logic  slot_valid,
    input slot_t slot_record
);

  localparam int unsigned STAGES = 2;
  localparam int unsigned HOST_READ_WAIT = ROUND_CYCLES + 1;
  localparam longint unsigned HALF_CYCLE = 64'h8000_0000;

  typedef struct packed {
    logic alive;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0] gen;
    logic start;
    logic dump;
    fields_t fields;
    shadow_t shadow;
    context_t old;
  } track_t;

  // Words and applied set of an integration
  typedef struct packed {
    logic [FREQ_W-1:0] b1c_freq;
    logic [FREQ_W-1:0] b1i_freq;
    logic [FREQ_W-1:0] code_freq;
    applied_t applied;
  } words_t;

  track_t track_q[STAGES];
  track_t t3;
  words_t [NUM_SLOTS-1:0] running_q;
  words_t [NUM_SLOTS-1:0] closed_q;
  logic [NUM_SLOTS-1:0][EPOCHS_W-1:0] next_epochs_q;
  logic [NUM_SLOTS-1:0][31:0] resid_q;
  logic [31:0] code_delay;
  logic [31:0] subcarrier_delay;
  words_t running_base;
  applied_t applied_expected;
  words_t closed_seen;
  logic [63:0] b1c_expected;
  logic [63:0] b1i_expected;
  logic [FRAC_W:0] code_sum;
  logic [TICK_W-1:0] tick_expected;
  logic epoch_boundary;
  logic [EPOCH_W-1:0] epoch_expected;
  logic [FREQ_W-1:0] code_freq_expected;
  logic [FREQ_W-1:0] slew_rate_expected;
  logic [SLEW_COUNT_W-1:0] slew_count_expected;
  logic half_boundary;
  logic [DITHER_W-1:0] dither_expected;
  logic [PRBS_W-1:0] prbs_expected;
  logic [SLOT_W-1:0] slot_index;
  logic slot_push;
  logic slot_push_last;
  force_t slot_force;

  default clocking cb @(posedge clk);
  endclocking

  assign slot_index = slot_record.slot;
  assign slot_push = slot_record.push;
  assign slot_push_last = slot_record.push_last;
  // The words are written a cycle before their record leaves the lane
  logic written_q;
  logic [SLOT_W-1:0] written_slot_q;
  logic written_parity_q;
  force_t words_q;

  assign slot_force = words_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= 1'b0;
    end else begin
      written_q <= words_write;
    end
    written_slot_q <= words_slot;
    written_parity_q <= words_parity;
    words_q <= words_data;
  end

  // Every closing push writes its words, in the row its record names
  a_closing_written :
  assert property (disable iff (!rst_n) slot_valid && slot_push && slot_push_last |->
      written_q && (written_slot_q == slot_index) &&
      (written_parity_q == slot_record.push_parity));

  a_written_closing :
  assert property (disable iff (!rst_n) written_q |->
      slot_valid && slot_push && slot_push_last && (slot_index == written_slot_q));

  a_words_known :
  assert property (disable iff (!rst_n) words_write |-> !$isunknown({words_slot, words_parity,
                                                                     words_data}));

  // The checker's own copy of the slot as read, carried to the write-back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q[0].alive <= 1'b0;
      track_q[1].alive <= 1'b0;
    end else begin
      track_q[0].alive <= s1_valid && s1_alive;
      track_q[0].slot <= s1_slot;
      track_q[0].gen <= s1_gen;
      track_q[0].start <= s1_start;
      track_q[0].dump <= dump;
      track_q[0].fields <= dump ? pending_fields[s1_slot] : '0;
      track_q[0].shadow <= pending[s1_slot];
      track_q[0].old <= s1_context;
      track_q[1] <= track_q[0];
    end
  end

  assign t3 = track_q[1];

  // One sample of the update, worked out apart from the lane
  always_comb begin
    b1c_expected = {t3.old.b1c.cycles, t3.old.b1c.phase} +
        {{32{t3.old.b1c.freq[FREQ_W-1]}}, t3.old.b1c.freq};
    b1i_expected = {t3.old.b1i.cycles, t3.old.b1i.phase} +
        {{32{t3.old.b1i.freq[FREQ_W-1]}}, t3.old.b1i.freq};
    if (t3.fields[FIELD_STEP] && t3.shadow.step[STEP_B1C]) begin
      b1c_expected = b1c_expected + HALF_CYCLE;
    end
    if (t3.fields[FIELD_STEP] && t3.shadow.step[STEP_B1I]) begin
      b1i_expected = b1i_expected + HALF_CYCLE;
    end

    code_sum = {1'b0, t3.old.frac} + {1'b0, t3.old.code_rate};
    tick_expected = t3.old.tick;
    if (code_sum[FRAC_W]) begin
      tick_expected = (t3.old.tick == code_ticks_last(t3.old.mode)) ? '0 : t3.old.tick + 1'b1;
    end
    epoch_boundary = code_sum[FRAC_W] && ((32'(tick_expected) % TICKS_B1I) == 0);
    epoch_expected = t3.old.epoch;
    if (epoch_boundary) begin
      epoch_expected = (32'(t3.old.epoch) == EPOCHS_PER_FRAME - 1) ? '0 : t3.old.epoch + 1'b1;
    end

    half_boundary   = code_sum[FRAC_W] && ((32'(tick_expected) % TICKS_HALF_EPOCH) == 0);
    dither_expected = {1'b0, t3.old.dither[DITHER_W-1:1]} ^ (t3.old.dither[0] ? DITHER_TAPS : '0);
    prbs_expected   = t3.old.prbs;
    if (code_sum[FRAC_W]) begin
      prbs_expected = {1'b0, t3.old.prbs[PRBS_W-1:1]} ^ (t3.old.prbs[0] ? PRBS_TAPS : '0);
    end

    code_freq_expected  = t3.fields[FIELD_CODE_FREQ] ? t3.shadow.code_freq : t3.old.code_freq;
    slew_rate_expected  = t3.old.slew_rate;
    slew_count_expected = (t3.old.slew_count != '0) ? t3.old.slew_count - 1'b1 : '0;
    if (t3.fields[FIELD_SLEW]) begin
      slew_rate_expected  = t3.shadow.slew_rate;
      slew_count_expected = t3.shadow.slew_count;
    end
  end

  // Words of each slot's running integration and of the one that closed at
  // its last dump, followed from the write-backs
  always_comb begin
    running_base = running_q[t3.slot];
    if (t3.start) begin
      running_base = '{
          b1c_freq: t3.old.b1c.freq,
          b1i_freq: t3.old.b1i.freq,
          code_freq: t3.old.code_freq,
          applied: '0
      };
    end
    applied_expected = '0;
    if (t3.fields[FIELD_SLEW]) begin
      applied_expected.slew_rate  = t3.shadow.slew_rate;
      applied_expected.slew_count = t3.shadow.slew_count;
    end
    applied_expected.step_b1c = t3.fields[FIELD_STEP] && t3.shadow.step[STEP_B1C];
    applied_expected.step_b1i = t3.fields[FIELD_STEP] && t3.shadow.step[STEP_B1I];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= '0;
      closed_q <= '0;
      next_epochs_q <= '0;
      resid_q <= '0;
    end else if (s3_alive) begin
      running_q[t3.slot] <= running_base;
      if (t3.dump) begin
        closed_q[t3.slot] <= running_base;
        running_q[t3.slot] <= '{
            b1c_freq: write_back.b1c.freq,
            b1i_freq: write_back.b1i.freq,
            code_freq: write_back.code_freq,
            applied: applied_expected
        };
        next_epochs_q[t3.slot] <= write_back.epochs_cur;
        resid_q[t3.slot] <= code_delay - subcarrier_delay;
      end
    end
  end

  // c and s of "Combined delay" modulo 2^32 for the context after the dump
  // sample, where only 14 f remains of c
  assign code_delay = 32'(64'(write_back.frac) * 64'd14);
  assign subcarrier_delay = 32'((64'(write_back.b1c.phase) - 64'(write_back.b1i.phase)) * 64'd2 -
                                HALF_CYCLE);

  assign closed_seen = '{
          b1c_freq: slot_force.b1c_freq,
          b1i_freq: slot_force.b1i_freq,
          code_freq: slot_force.code_freq,
          applied: '{
              slew_rate: unsigned'(slot_force.slew_rate),
              slew_count: slot_force.slew_count,
              step_b1c: slot_force.step_b1c,
              step_b1i: slot_force.step_b1i
          }
      };

  // The closing push carries the words of its integration and those in force after it
  a_closing_words :
  assert property (disable iff (!rst_n) slot_valid && slot_push && slot_push_last |->
      closed_seen == closed_q[slot_index] &&
      slot_force.next_b1c_freq == running_q[slot_index].b1c_freq &&
      slot_force.next_b1i_freq == running_q[slot_index].b1i_freq &&
      slot_force.next_epochs == next_epochs_q[slot_index]);

  a_closing_delay_resid :
  assert property (disable iff (!rst_n) slot_valid && slot_push && slot_push_last |->
      unsigned'(slot_force.delay_resid) == resid_q[slot_index]);

  a_applied_kept :
  assert property (disable iff (!rst_n) s3_alive && !t3.dump && !t3.start |->
      write_back.applied == t3.old.applied);

  // Write-back follows every live read exactly once, unless a stop or restart came between
  a_write_back_follows :
  assert property (disable iff (!rst_n) t3.alive && (gen[t3.slot] == t3.gen) |->
      s3_alive && (s3_slot == t3.slot));

  a_write_back_has_read :
  assert property (disable iff (!rst_n) s3_alive |-> t3.alive && (s3_slot == t3.slot));

  // Phases advance by their words, with the one step allowed at a dump
  a_b1c_phase :
  assert property (disable iff (!rst_n) s3_alive |->
      {write_back.b1c.cycles, write_back.b1c.phase} == b1c_expected);

  a_b1i_phase :
  assert property (disable iff (!rst_n) s3_alive |->
      {write_back.b1i.cycles, write_back.b1i.phase} == b1i_expected);

  // Words and slews change only at the dump
  a_words :
  assert property (disable iff (!rst_n) s3_alive |->
      write_back.b1c.freq == (t3.fields[FIELD_B1C_FREQ] ? t3.shadow.b1c_freq : t3.old.b1c.freq) &&
      write_back.b1i.freq == (t3.fields[FIELD_B1I_FREQ] ? t3.shadow.b1i_freq : t3.old.b1i.freq) &&
      write_back.code_freq == code_freq_expected);

  a_slew :
  assert property (disable iff (!rst_n) s3_alive |->
      write_back.slew_rate == slew_rate_expected && write_back.slew_count == slew_count_expected &&
      write_back.code_rate == code_freq_expected +
          ((slew_count_expected != '0) ? slew_rate_expected : '0));

  a_no_fields_without_dump :
  assert property (disable iff (!rst_n) t3.alive && !t3.dump |-> t3.fields == '0);

  // The code phase only moves forward, one carry at most
  a_code_forward :
  assert property (disable iff (!rst_n) s3_alive |->
      write_back.frac == code_sum[FRAC_W-1:0] && write_back.tick == tick_expected &&
      write_back.epoch == epoch_expected);

  a_epoch_tick :
  assert property (disable iff (!rst_n) s3_alive |->
      32'(write_back.epoch_tick) == 32'(write_back.tick) % TICKS_B1I &&
      32'(write_back.epoch_mod) == 32'(write_back.epoch) % EPOCH_MOD);

  a_static :
  assert property (disable iff (!rst_n) s3_alive |-> write_back.mode == t3.old.mode &&
      write_back.spacing_b1i == t3.old.spacing_b1i && write_back.spacing_b1c == t3.old.spacing_b1c);

  a_sequences :
  assert property (disable iff (!rst_n) s3_alive |->
      write_back.dither == dither_expected && write_back.prbs == prbs_expected);

  // Tags of the half-epoch handed on with the next sample
  a_push :
  assert property (disable iff (!rst_n) s3_alive |-> write_back.push.due == half_boundary &&
      write_back.push.epoch == t3.old.epoch && write_back.push.half == epoch_boundary &&
      write_back.push.last == t3.dump);

  // Integration state changes at epoch boundaries, length and phases only at the dump
  a_dump_on_boundary :
  assert property (disable iff (!rst_n) t3.alive && t3.dump |-> epoch_boundary);

  a_integration :
  assert property (disable iff (!rst_n) s3_alive |->
      (t3.dump ? (write_back.epochs_done == '0) :
       (write_back.epochs_cur == t3.old.epochs_cur &&
        write_back.epochs_done == t3.old.epochs_done + EPOCHS_W'(epoch_boundary))) &&
      (epoch_boundary || write_back.end_next == t3.old.end_next));

  a_wipe :
  assert property (disable iff (!rst_n) s3_alive && !t3.dump && !t3.start |->
      write_back.wipe == t3.old.wipe && write_back.push.wipe == t3.old.wipe);

  // The write data follows the write-back whenever the write-back writes, and
  // the start context whenever the host writes
  a_write_select :
  assert property (disable iff (!rst_n) ram_wr_enable |-> wb_select == s3_alive);

  a_write_select_host :
  assert property (disable iff (!rst_n) host_wr_grant |-> !wb_select);

  // Host access only in cycles that the pipeline leaves free
  a_free_write :
  assert property (disable iff (!rst_n) host_wr_grant |-> host_wr_en && !s3_valid);

  a_free_read :
  assert property (disable iff (!rst_n) host_rd_grant |-> $past(
      host_rd_en && ram_rd_enable && !rd_valid && (ram_rd_addr == host_rd_slot)
  ));

  // The host holds its read until the grant, which comes within a round
  a_host_read_held :
  assert property (disable iff (!rst_n) host_rd_grant |-> host_rd_slot == $past(host_rd_slot));

  a_host_read_served :
  assert property (disable iff (!rst_n) host_rd_en && !host_rd_grant |->
      ##[1:HOST_READ_WAIT] host_rd_grant);

  // Context RAM. A read of the word being written is undefined, so the host
  // never reads that way and a live slot never uses such a read.
  a_host_read_clean :
  assert property (disable iff (!rst_n) host_rd_grant |-> $past(
      !(ram_wr_enable && (ram_wr_addr == ram_rd_addr))
  ));

  a_live_read_known :
  assert property (disable iff (!rst_n) s1_alive |-> s1_valid && read_known);

  a_write_known :
  assert property (disable iff (!rst_n) ram_wr_enable |-> !$isunknown(
      ram_wr_addr
  ) && !$isunknown(
      ram_wr_data
  ));

  a_read_address_known :
  assert property (disable iff (!rst_n) ram_rd_enable |-> !$isunknown(ram_rd_addr));

  // Nothing unknown leaves the lane, also for slots never written
  a_slot_record_known :
  assert property (disable iff (!rst_n) slot_valid |-> !$isunknown(slot_record));

  a_dump_known :
  assert property (disable iff (!rst_n) dump |-> !$isunknown(dump_epoch));

  a_latch_known :
  assert property (disable iff (!rst_n) latch_valid |-> !$isunknown(latch_data));

  a_host_read_known :
  assert property (disable iff (!rst_n) host_rd_grant |-> !$isunknown(host_rd_data));

  c_host_read_deferred :
  cover property (disable iff (!rst_n) host_rd_en && !rd_valid && !host_rd_grant &&
      ram_wr_enable && (ram_wr_addr == host_rd_slot));

  c_start_write_meets_read :
  cover property (disable iff (!rst_n) host_wr_grant && rd_valid && (ram_rd_addr == ram_wr_addr));

  c_step :
  cover property (disable iff (!rst_n) s3_alive && t3.fields[FIELD_STEP]);

  c_slew_across_epoch :
  cover property (disable iff (!rst_n) s3_alive && epoch_boundary && (t3.old.slew_count != '0));

endmodule

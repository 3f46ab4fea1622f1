// Shadow registers of the 24 channels. The host and the loop each fill their
// own staging and commit a set of fields into the channel's pending shadow,
// which the lane reads and clears at the channel's dump. A set of a pending
// flag wins over the dump's clear, and a start or stop clears everything.
module lnt_nco_shadow
  import lnt_pkg::*;
  import lnt_nco_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host shadow registers
    input  logic                           host_wr_en,
    input  logic        [      CHAN_W-1:0] host_wr_channel,
    input  shadow_reg_e                    host_wr_register,
    input  reg_data_t                      host_wr_data,
    output shadow_t     [NUM_CHANNELS-1:0] host_shadow,

    // Host commit, already checked against the run state and generation
    input logic                 host_commit_valid,
    input logic    [CHAN_W-1:0] host_commit_channel,
    input fields_t              host_commit_fields,

    // Loop port
    input  logic       loop_valid,
    output logic       loop_ready,
    input  shadow_wr_t loop_write,

    // Channel state
    input logic [NUM_CHANNELS-1:0][GEN_W-1:0] gen,
    input logic [NUM_CHANNELS-1:0]            running,
    input logic [NUM_CHANNELS-1:0]            gen_bump,

    // Dumps in the lanes
    input logic [NUM_ENGINES-1:0]              dump_valid,
    input logic [NUM_ENGINES-1:0][ SLOT_W-1:0] dump_slot,
    input logic [NUM_ENGINES-1:0][EPOCH_W-1:0] dump_epoch,

    output shadow_t [NUM_CHANNELS-1:0] pending,
    output fields_t [NUM_CHANNELS-1:0] pending_fields,

    // Loop commits dropped for an old generation, and those that came late
    output logic loop_stale,
    output logic loop_late
);

  localparam logic [CHAN_W-1:0] LAST_CHANNEL = CHAN_W'(NUM_CHANNELS - 1);

  logic loop_ready_q;
  shadow_t loop_staging_q;
  shadow_t [NUM_CHANNELS-1:0] host_shadow_q;
  shadow_t [NUM_CHANNELS-1:0] pending_q;
  fields_t [NUM_CHANNELS-1:0] fields_q;
  logic [NUM_CHANNELS-1:0][EPOCH_W-1:0] last_dump_epoch_q;

  logic loop_take;
  logic loop_commit;
  logic [CHAN_W-1:0] loop_channel;
  fields_t loop_fields;
  logic [EPOCH_W-1:0] loop_tag;
  logic loop_apply;
  logic [GEN_W-1:0] loop_gen_sel;
  logic loop_bump_sel;
  logic loop_running_sel;
  logic [EPOCH_W-1:0] loop_dump_epoch_sel;
  logic loop_dump_hit_sel;

  logic [NUM_CHANNELS-1:0] dump_hit;
  logic [NUM_CHANNELS-1:0][EPOCH_W-1:0] dump_hit_epoch;
  fields_t [NUM_CHANNELS-1:0] loop_set;
  fields_t [NUM_CHANNELS-1:0] host_set;

  // Loop port, ready from the first cycle after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_ready_q <= 1'b0;
    end else begin
      loop_ready_q <= 1'b1;
    end
  end

  assign loop_ready = loop_ready_q;
  assign loop_take  = loop_valid && loop_ready_q;

  // Loop staging
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_staging_q <= '0;
    end else if (loop_take) begin
      case (loop_write.field)
        SHADOW_B1C_FREQ: loop_staging_q.b1c_freq <= loop_write.data;
        SHADOW_B1I_FREQ: loop_staging_q.b1i_freq <= loop_write.data;
        SHADOW_CODE_FREQ: loop_staging_q.code_freq <= loop_write.data;
        SHADOW_SLEW_RATE: loop_staging_q.slew_rate <= loop_write.data;
        SHADOW_SLEW_COUNT: loop_staging_q.slew_count <= loop_write.data[SLEW_COUNT_W-1:0];
        SHADOW_STEP: loop_staging_q.step <= loop_write.data[STEP_W-1:0];
        default: ;
      endcase
    end
  end

  // Loop commit checks
  assign loop_channel = loop_write.channel;
  assign loop_fields = loop_write.data[COMMIT_FIELDS_LSB+:NUM_FIELDS];
  assign loop_tag = loop_write.data[COMMIT_TAG_LSB+:EPOCH_W];
  assign loop_commit = loop_take && (loop_write.field == SHADOW_COMMIT) &&
      (loop_write.channel <= LAST_CHANNEL);

  always_comb begin
    loop_gen_sel = '0;
    loop_bump_sel = 1'b0;
    loop_running_sel = 1'b0;
    loop_dump_epoch_sel = '0;
    loop_dump_hit_sel = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (loop_channel == CHAN_W'(c)) begin
        loop_gen_sel = gen[c];
        loop_bump_sel = gen_bump[c];
        loop_running_sel = running[c];
        loop_dump_epoch_sel = last_dump_epoch_q[c];
        loop_dump_hit_sel = dump_hit[c];
      end
    end
  end

  // A commit in the cycle of a start or stop belongs to the old run
  assign loop_stale = loop_commit && ((loop_gen_sel != loop_write.gen) || loop_bump_sel);
  assign loop_apply = loop_commit && !loop_stale && loop_running_sel && (loop_fields != '0);

  // A commit is late when the channel has dumped since the integration it was
  // computed from, or dumps in this very cycle
  assign loop_late  = loop_apply && ((loop_tag != loop_dump_epoch_sel) || loop_dump_hit_sel);

  // Dumps, per channel
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      dump_hit[c] = dump_valid[c/NUM_SLOTS] && (dump_slot[c/NUM_SLOTS] == SLOT_W'(c % NUM_SLOTS));
      dump_hit_epoch[c] = dump_epoch[c/NUM_SLOTS];
    end
  end

  // Commits, the host after the loop
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      loop_set[c] = (loop_apply && (loop_channel == CHAN_W'(c))) ? loop_fields : '0;
      host_set[c] = (host_commit_valid && (host_commit_channel == CHAN_W'(c))) ?
          host_commit_fields : '0;
    end
  end

  // Host shadow registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_shadow_q <= '0;
    end else if (host_wr_en) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (host_wr_channel == CHAN_W'(c)) begin
          case (host_wr_register)
            SHD_B1C_FREQ: host_shadow_q[c].b1c_freq <= host_wr_data;
            SHD_B1I_FREQ: host_shadow_q[c].b1i_freq <= host_wr_data;
            SHD_CODE_FREQ: host_shadow_q[c].code_freq <= host_wr_data;
            SHD_SLEW_RATE: host_shadow_q[c].slew_rate <= host_wr_data;
            SHD_SLEW_COUNT: host_shadow_q[c].slew_count <= host_wr_data[SLEW_COUNT_W-1:0];
            SHD_STEP: host_shadow_q[c].step <= host_wr_data[STEP_W-1:0];
            default: ;
          endcase
        end
      end
    end
  end

  // Pending shadow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      fields_q <= '0;
      last_dump_epoch_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (gen_bump[c]) begin
          fields_q[c] <= '0;
        end else begin
          fields_q[c] <= (fields_q[c] & ~{NUM_FIELDS{dump_hit[c]}}) | loop_set[c] | host_set[c];
        end

        if (host_set[c][FIELD_B1C_FREQ]) begin
          pending_q[c].b1c_freq <= host_shadow_q[c].b1c_freq;
        end else if (loop_set[c][FIELD_B1C_FREQ]) begin
          pending_q[c].b1c_freq <= loop_staging_q.b1c_freq;
        end

        if (host_set[c][FIELD_B1I_FREQ]) begin
          pending_q[c].b1i_freq <= host_shadow_q[c].b1i_freq;
        end else if (loop_set[c][FIELD_B1I_FREQ]) begin
          pending_q[c].b1i_freq <= loop_staging_q.b1i_freq;
        end

        if (host_set[c][FIELD_CODE_FREQ]) begin
          pending_q[c].code_freq <= host_shadow_q[c].code_freq;
        end else if (loop_set[c][FIELD_CODE_FREQ]) begin
          pending_q[c].code_freq <= loop_staging_q.code_freq;
        end

        if (host_set[c][FIELD_SLEW]) begin
          pending_q[c].slew_rate  <= host_shadow_q[c].slew_rate;
          pending_q[c].slew_count <= host_shadow_q[c].slew_count;
        end else if (loop_set[c][FIELD_SLEW]) begin
          pending_q[c].slew_rate  <= loop_staging_q.slew_rate;
          pending_q[c].slew_count <= loop_staging_q.slew_count;
        end

        if (host_set[c][FIELD_STEP]) begin
          pending_q[c].step <= host_shadow_q[c].step;
        end else if (loop_set[c][FIELD_STEP]) begin
          pending_q[c].step <= loop_staging_q.step;
        end

        if (dump_hit[c]) begin
          last_dump_epoch_q[c] <= dump_hit_epoch[c];
        end
      end
    end
  end

  assign host_shadow = host_shadow_q;
  assign pending = pending_q;
  assign pending_fields = fields_q;

endmodule

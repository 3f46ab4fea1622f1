// NCO register window, 256 bytes a channel. Staging and shadow registers are
// flops here and in the shadow unit. A GO hands a copy of the channel's
// staging registers to the start checks and answers when they are done, and a
// read of NCO_B1C_PHASE snapshots the live entry through a free read cycle.
module lnt_nco_regs
  import lnt_pkg::*;
  import lnt_nco_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register bus
    input  logic                       req_valid,
    output logic                       req_ready,
    input  logic                       req_write,
    input  reg_addr_t                  req_addr,
    input  reg_data_t                  req_wdata,
    input  logic      [REG_STRB_W-1:0] req_wstrb,
    output logic                       rsp_valid,
    output reg_data_t                  rsp_rdata,
    output logic                       rsp_error,

    // Slew limit
    input logic [FREQ_W-1:0] f_tick,

    // Channel state
    input run_e    [NUM_CHANNELS-1:0]            run_state,
    input logic    [NUM_CHANNELS-1:0][GEN_W-1:0] gen,
    input logic    [NUM_CHANNELS-1:0]            start_late,
    input logic    [NUM_CHANNELS-1:0]            slewing,
    input fields_t [NUM_CHANNELS-1:0]            pending_fields,
    input shadow_t [NUM_CHANNELS-1:0]            host_shadow,

    // Start and stop
    output logic                  go_valid,
    output logic     [CHAN_W-1:0] go_channel,
    output staging_t              go_staging,
    input  logic                  go_done,
    input  logic                  go_refused,
    output logic                  stop_valid,
    output logic     [CHAN_W-1:0] stop_channel,

    // Shadow registers and commits
    output logic                     shd_wr_en,
    output logic        [CHAN_W-1:0] shd_wr_channel,
    output shadow_reg_e              shd_wr_register,
    output reg_data_t                shd_wr_data,
    output logic                     commit_valid,
    output logic        [CHAN_W-1:0] commit_channel,
    output fields_t                  commit_fields,
    output logic                     commit_stale,

    // Read port of the lanes' context arrays
    output logic     [NUM_ENGINES-1:0] ctx_rd_en,
    output logic     [     SLOT_W-1:0] ctx_rd_slot,
    input  logic     [NUM_ENGINES-1:0] ctx_rd_grant,
    input  context_t [NUM_ENGINES-1:0] ctx_rd_data
);

  localparam int unsigned OFFSET_W = $clog2(NCO_STRIDE);
  localparam int unsigned START_GO_BIT = 0;
  localparam int unsigned START_STOP_BIT = 1;
  localparam int unsigned STATUS_LATE_BIT = 2;
  localparam int unsigned STATUS_SLEWING_BIT = 3;
  localparam int unsigned STATUS_PENDING_LSB = 4;
  localparam int unsigned STATUS_GEN_LSB = 16;

  typedef enum logic [2:0] {
    REGS_IDLE = 3'd0,
    REGS_DECODE = 3'd1,
    REGS_GO = 3'd2,
    REGS_SNAP = 3'd3,
    REGS_LIVE = 3'd4
  } regs_e;

  // Live values of one channel, as taken by a snapshot
  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    carrier_t b1c;
    carrier_t b1i;
    logic [FRAC_W-1:0] code_frac;
    logic [TICK_W-1:0] code_tick;
    logic [FREQ_W-1:0] code_freq;
    logic [EPOCH_W-1:0] epoch;
  } snapshot_t;

  regs_e state_q;
  logic write_q;
  logic [CHAN_W-1:0] channel_q;
  reg_addr_t offset_q;
  reg_data_t wdata_q;
  logic bad_q;

  logic rsp_valid_q;
  logic rsp_error_q;
  reg_data_t rsp_rdata_q;

  staging_t [NUM_CHANNELS-1:0] staging_q;
  logic snap_valid_q;
  snapshot_t snap_q;

  logic req_bad;
  run_e run_sel;
  logic [GEN_W-1:0] gen_sel;
  logic late_sel;
  logic slewing_sel;
  fields_t pending_sel;
  logic rd_grant_sel;
  snapshot_t rd_snap_sel;
  logic [ENGINE_W-1:0] lane;
  logic [SLOT_W-1:0] slot;
  staging_t staging;
  shadow_t shadow;

  // Decode of the held request
  logic is_staging;
  logic is_shadow;
  logic is_start;
  logic is_status;
  logic is_commit;
  logic is_live;
  logic mapped;
  logic go_bit;
  logic stop_bit;
  fields_t fields;
  logic [GEN_W-1:0] commit_gen;
  logic channel_running;
  logic slew_refused;
  logic [FREQ_W-1:0] slew_magnitude;
  logic snap_hit;
  reg_data_t read_value;
  reg_data_t status;
  reg_data_t live_value;
  logic [1:0] run_code;

  // Request capture
  assign req_ready = state_q == REGS_IDLE;
  assign req_bad = (req_addr[1:0] != 2'b00) || (req_write && (req_wstrb != '1)) ||
      (req_addr < NCO_BASE) || (req_addr >= NCO_BASE + NCO_SIZE);

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      write_q <= req_write;
      channel_q <= req_addr[OFFSET_W+:CHAN_W];
      offset_q <= req_addr & (NCO_STRIDE - 20'h1);
      wdata_q <= req_wdata;
      bad_q <= req_bad;
    end
  end

  assign lane = channel_q[CHAN_W-1:SLOT_W];
  assign slot = channel_q[SLOT_W-1:0];

  // Channel and lane selects. An address past the last channel is refused.
  always_comb begin
    staging = '0;
    shadow = '0;
    run_sel = RUN_STOPPED;
    gen_sel = '0;
    late_sel = 1'b0;
    slewing_sel = 1'b0;
    pending_sel = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (channel_q == CHAN_W'(c)) begin
        staging = staging_q[c];
        shadow = host_shadow[c];
        run_sel = run_state[c];
        gen_sel = gen[c];
        late_sel = start_late[c];
        slewing_sel = slewing[c];
        pending_sel = pending_fields[c];
      end
    end
  end

  always_comb begin
    rd_grant_sel = 1'b0;
    rd_snap_sel  = '0;
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      if (lane == ENGINE_W'(e)) begin
        rd_grant_sel = ctx_rd_grant[e];
        rd_snap_sel = '{
            channel: channel_q,
            b1c: ctx_rd_data[e].b1c,
            b1i: ctx_rd_data[e].b1i,
            code_frac: ctx_rd_data[e].frac,
            code_tick: ctx_rd_data[e].tick,
            code_freq: ctx_rd_data[e].code_freq,
            epoch: ctx_rd_data[e].epoch
        };
      end
    end
  end

  // Register classes
  assign is_staging = offset_q inside {NCO_STG_B1C_PHASE, NCO_STG_B1C_FREQ, NCO_STG_B1I_PHASE,
                                       NCO_STG_B1I_FREQ, NCO_STG_CODE_FRAC, NCO_STG_CODE_TICK,
                                       NCO_STG_CODE_FREQ, NCO_STG_EPOCH, NCO_STG_START_LO,
                                       NCO_STG_START_HI};
  assign is_shadow = offset_q inside {NCO_SHD_B1C_FREQ, NCO_SHD_B1I_FREQ, NCO_SHD_CODE_FREQ,
                                      NCO_SHD_SLEW_RATE, NCO_SHD_SLEW_COUNT, NCO_SHD_STEP};
  assign is_start = offset_q == NCO_START;
  assign is_status = offset_q == NCO_STATUS;
  assign is_commit = offset_q == NCO_COMMIT;
  assign is_live = offset_q inside {NCO_B1C_PHASE, NCO_B1C_CYCLES, NCO_B1C_FREQ, NCO_B1I_PHASE,
                                    NCO_B1I_CYCLES, NCO_B1I_FREQ, NCO_CODE_FRAC, NCO_CODE_TICK,
                                    NCO_CODE_FREQ, NCO_EPOCH};
  assign mapped = !bad_q && (is_staging || is_shadow || is_start || is_status || is_commit ||
                             is_live);

  assign go_bit = wdata_q[START_GO_BIT];
  assign stop_bit = wdata_q[START_STOP_BIT];
  assign fields = wdata_q[COMMIT_FIELDS_LSB+:NUM_FIELDS];
  assign commit_gen = wdata_q[COMMIT_GEN_LSB+:GEN_W];
  assign channel_running = run_sel == RUN_RUNNING;
  assign slew_magnitude = wdata_q[FREQ_W-1] ? (~wdata_q + 1'b1) : wdata_q;
  assign slew_refused = (offset_q == NCO_SHD_SLEW_RATE) && (slew_magnitude > (f_tick >> 1));
  assign snap_hit = snap_valid_q && (snap_q.channel == channel_q) && (offset_q != NCO_B1C_PHASE);

  // Status word
  always_comb begin
    case (run_sel)
      RUN_STOPPED: run_code = STATUS_STOPPED;
      RUN_RUNNING: run_code = STATUS_RUNNING;
      default: run_code = STATUS_STARTING;
    endcase
    status = '0;
    status[1:0] = run_code;
    status[STATUS_LATE_BIT] = late_sel;
    status[STATUS_SLEWING_BIT] = slewing_sel;
    status[STATUS_PENDING_LSB+:NUM_FIELDS] = pending_sel;
    status[STATUS_GEN_LSB+:GEN_W] = gen_sel;
  end

  // Read values of staging, shadow and status registers
  always_comb begin
    read_value = '0;
    case (offset_q)
      NCO_STG_B1C_PHASE: read_value = staging.b1c_phase;
      NCO_STG_B1C_FREQ: read_value = staging.b1c_freq;
      NCO_STG_B1I_PHASE: read_value = staging.b1i_phase;
      NCO_STG_B1I_FREQ: read_value = staging.b1i_freq;
      NCO_STG_CODE_FRAC: read_value = staging.code_frac;
      NCO_STG_CODE_TICK: read_value = REG_DATA_W'(staging.code_tick);
      NCO_STG_CODE_FREQ: read_value = staging.code_freq;
      NCO_STG_EPOCH: read_value = REG_DATA_W'(staging.epoch);
      NCO_STG_START_LO: read_value = staging.start_index[REG_DATA_W-1:0];
      NCO_STG_START_HI: read_value = REG_DATA_W'(staging.start_index[INDEX_W-1:REG_DATA_W]);
      NCO_STATUS: read_value = status;
      NCO_SHD_B1C_FREQ: read_value = shadow.b1c_freq;
      NCO_SHD_B1I_FREQ: read_value = shadow.b1i_freq;
      NCO_SHD_CODE_FREQ: read_value = shadow.code_freq;
      NCO_SHD_SLEW_RATE: read_value = shadow.slew_rate;
      NCO_SHD_SLEW_COUNT: read_value = REG_DATA_W'(shadow.slew_count);
      NCO_SHD_STEP: read_value = REG_DATA_W'(shadow.step);
      default: read_value = '0;
    endcase
  end

  // Live values from the snapshot
  always_comb begin
    live_value = '0;
    case (offset_q)
      NCO_B1C_PHASE: live_value = snap_q.b1c.phase;
      NCO_B1C_CYCLES: live_value = snap_q.b1c.cycles;
      NCO_B1C_FREQ: live_value = snap_q.b1c.freq;
      NCO_B1I_PHASE: live_value = snap_q.b1i.phase;
      NCO_B1I_CYCLES: live_value = snap_q.b1i.cycles;
      NCO_B1I_FREQ: live_value = snap_q.b1i.freq;
      NCO_CODE_FRAC: live_value = snap_q.code_frac;
      NCO_CODE_TICK: live_value = REG_DATA_W'(snap_q.code_tick);
      NCO_CODE_FREQ: live_value = snap_q.code_freq;
      NCO_EPOCH: live_value = REG_DATA_W'(snap_q.epoch);
      default: live_value = '0;
    endcase
  end

  // Access sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= REGS_IDLE;
      rsp_valid_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
      snap_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= 1'b0;
      case (state_q)
        REGS_IDLE: begin
          if (req_valid) begin
            state_q <= REGS_DECODE;
          end
        end

        REGS_DECODE: begin
          rsp_error_q <= 1'b0;
          rsp_rdata_q <= '0;
          if (!mapped || (write_q && (is_status || is_live)) || (write_q && slew_refused)) begin
            rsp_valid_q <= 1'b1;
            rsp_error_q <= 1'b1;
            state_q <= REGS_IDLE;
          end else if (write_q && is_start) begin
            if (go_bit == stop_bit) begin
              rsp_valid_q <= 1'b1;
              rsp_error_q <= 1'b1;
              state_q <= REGS_IDLE;
            end else if (stop_bit) begin
              rsp_valid_q <= 1'b1;
              state_q <= REGS_IDLE;
            end else begin
              state_q <= REGS_GO;
            end
          end else if (write_q && is_commit) begin
            rsp_valid_q <= 1'b1;
            rsp_error_q <= (fields == '0) || !channel_running;
            state_q <= REGS_IDLE;
          end else if (!write_q && is_live) begin
            if (snap_hit) begin
              rsp_valid_q <= 1'b1;
              rsp_rdata_q <= live_value;
              state_q <= REGS_IDLE;
            end else begin
              state_q <= REGS_SNAP;
            end
          end else begin
            rsp_valid_q <= 1'b1;
            rsp_rdata_q <= write_q ? '0 : read_value;
            state_q <= REGS_IDLE;
          end
        end

        REGS_GO: begin
          if (go_done) begin
            rsp_valid_q <= 1'b1;
            rsp_error_q <= go_refused;
            state_q <= REGS_IDLE;
          end
        end

        REGS_SNAP: begin
          if (rd_grant_sel) begin
            snap_valid_q <= 1'b1;
            state_q <= REGS_LIVE;
          end
        end

        REGS_LIVE: begin
          rsp_valid_q <= 1'b1;
          rsp_rdata_q <= live_value;
          state_q <= REGS_IDLE;
        end

        default: begin
          state_q <= REGS_IDLE;
        end
      endcase
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp_error = rsp_error_q;
  assign rsp_rdata = rsp_rdata_q;

  // Staging registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staging_q <= '0;
    end else if ((state_q == REGS_DECODE) && mapped && write_q && is_staging) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (channel_q == CHAN_W'(c)) begin
          case (offset_q)
            NCO_STG_B1C_PHASE: staging_q[c].b1c_phase <= wdata_q;
            NCO_STG_B1C_FREQ: staging_q[c].b1c_freq <= wdata_q;
            NCO_STG_B1I_PHASE: staging_q[c].b1i_phase <= wdata_q;
            NCO_STG_B1I_FREQ: staging_q[c].b1i_freq <= wdata_q;
            NCO_STG_CODE_FRAC: staging_q[c].code_frac <= wdata_q;
            NCO_STG_CODE_TICK: staging_q[c].code_tick <= wdata_q[TICK_W-1:0];
            NCO_STG_CODE_FREQ: staging_q[c].code_freq <= wdata_q;
            NCO_STG_EPOCH: staging_q[c].epoch <= wdata_q[EPOCH_W-1:0];
            NCO_STG_START_LO: staging_q[c].start_index[REG_DATA_W-1:0] <= wdata_q;
            NCO_STG_START_HI: begin
              staging_q[c].start_index[INDEX_W-1:REG_DATA_W] <= wdata_q[START_HI_W-1:0];
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Snapshot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_q <= '0;
    end else if ((state_q == REGS_SNAP) && rd_grant_sel) begin
      snap_q <= rd_snap_sel;
    end
  end

  // Commands
  assign stop_valid = (state_q == REGS_DECODE) && mapped && write_q && is_start && stop_bit &&
      !go_bit;
  assign stop_channel = channel_q;

  // A GO takes a copy of the staging registers, held until the checks are done
  assign go_valid = state_q == REGS_GO;
  assign go_channel = channel_q;
  assign go_staging = staging;

  assign shd_wr_en = (state_q == REGS_DECODE) && mapped && write_q && is_shadow && !slew_refused;
  assign shd_wr_channel = channel_q;
  assign shd_wr_data = wdata_q;

  always_comb begin
    case (offset_q)
      NCO_SHD_B1C_FREQ: shd_wr_register = SHD_B1C_FREQ;
      NCO_SHD_B1I_FREQ: shd_wr_register = SHD_B1I_FREQ;
      NCO_SHD_CODE_FREQ: shd_wr_register = SHD_CODE_FREQ;
      NCO_SHD_SLEW_RATE: shd_wr_register = SHD_SLEW_RATE;
      NCO_SHD_SLEW_COUNT: shd_wr_register = SHD_SLEW_COUNT;
      default: shd_wr_register = SHD_STEP;
    endcase
  end

  // A commit for another generation is dropped with an OKAY and counted
  assign commit_valid = (state_q == REGS_DECODE) && mapped && write_q && is_commit &&
      (fields != '0) && channel_running && (commit_gen == gen_sel);
  assign commit_stale = (state_q == REGS_DECODE) && mapped && write_q && is_commit &&
      (fields != '0) && channel_running && (commit_gen != gen_sel);
  assign commit_channel = channel_q;
  assign commit_fields = fields;

  // Snapshot read
  always_comb begin
    ctx_rd_en = '0;
    if (state_q == REGS_SNAP) begin
      ctx_rd_en[lane] = 1'b1;
    end
  end

  assign ctx_rd_slot = slot;

endmodule

// NCO register window, 256 bytes a channel. Staging and shadow registers are
// flops here and in the shadow unit. The request is registered once before the
// slave cell decodes it, so the earliest answer comes two cycles after the
// request. A GO hands a copy of the channel's staging registers to the start
// checks and is held until they are done, and a read of NCO_B1C_PHASE
// snapshots the live entry through a free read cycle.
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
  localparam int unsigned WINDOW_OFFSET_W = OFFSET_W + CHAN_W;
  localparam int unsigned START_GO_BIT = 0;
  localparam int unsigned START_STOP_BIT = 1;
  localparam int unsigned STATUS_LATE_BIT = 2;
  localparam int unsigned STATUS_SLEWING_BIT = 3;
  localparam int unsigned STATUS_PENDING_LSB = 4;
  localparam int unsigned STATUS_GEN_LSB = 16;

  typedef enum logic [1:0] {
    REGS_IDLE = 2'd0,
    REGS_GO   = 2'd1,
    REGS_SNAP = 2'd2,
    REGS_LIVE = 2'd3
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
  logic stage_valid_q;
  logic write_q;
  reg_addr_t addr_q;
  reg_data_t wdata_q;
  logic [REG_STRB_W-1:0] wstrb_q;
  logic [CHAN_W-1:0] channel;
  reg_addr_t reg_offset;

  staging_t [NUM_CHANNELS-1:0] staging_q;
  logic snap_valid_q;
  snapshot_t snap_q;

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

  // Decode of the registered request
  logic is_staging;
  logic is_shadow;
  logic is_start;
  logic is_status;
  logic is_commit;
  logic is_live;
  logic mapped;
  logic read_only;
  logic refused;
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
  reg_data_t read_data;
  logic [1:0] run_code;
  logic go_take;
  logic snap_take;
  logic hold;
  logic held_done;
  logic held_error;
  reg_data_t held_data;

  // Window signals from the slave cell
  logic access;
  logic error;
  logic request_ok;
  logic write_ok;
  logic [WINDOW_OFFSET_W-1:0] offset;

  // Request stage
  lnt_reg_if stage_bus ();

  assign req_ready = stage_bus.req_ready && !stage_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= req_valid && req_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      write_q <= req_write;
      addr_q  <= req_addr;
      wdata_q <= req_wdata;
      wstrb_q <= req_wstrb;
    end
  end

  assign stage_bus.req_valid = stage_valid_q;
  assign stage_bus.req_write = write_q;
  assign stage_bus.req_addr = addr_q;
  assign stage_bus.req_wdata = wdata_q;
  assign stage_bus.req_wstrb = wstrb_q;

  assign rsp_valid = stage_bus.rsp_valid;
  assign rsp_error = stage_bus.rsp_error;
  assign rsp_rdata = stage_bus.rsp_rdata;

  lnt_reg_slave #(
      .BASE(NCO_BASE),
      .OFFSET_W(WINDOW_OFFSET_W)
  ) u_slave (
      .clk(clk),
      .rst_n(rst_n),
      .reg_bus(stage_bus),
      .mapped(mapped),
      .read_only(read_only),
      .refused(refused),
      .read_data(read_data),
      .hold(hold),
      .held_done(held_done),
      .held_error(held_error),
      .held_data(held_data),
      .access(access),
      .offset(offset),
      .request_ok(request_ok),
      .error(error),
      .write_ok(write_ok)
  );

  assign channel = offset[OFFSET_W+:CHAN_W];
  assign reg_offset = reg_addr_t'(offset[OFFSET_W-1:0]);

  assign lane = channel[CHAN_W-1:SLOT_W];
  assign slot = channel[SLOT_W-1:0];

  // Channel and lane selects
  always_comb begin
    staging = '0;
    shadow = '0;
    run_sel = RUN_STOPPED;
    gen_sel = '0;
    late_sel = 1'b0;
    slewing_sel = 1'b0;
    pending_sel = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (channel == CHAN_W'(c)) begin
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
            channel: channel,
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
  assign is_staging = reg_offset inside {NCO_STG_B1C_PHASE, NCO_STG_B1C_FREQ, NCO_STG_B1I_PHASE,
                                       NCO_STG_B1I_FREQ, NCO_STG_CODE_FRAC, NCO_STG_CODE_TICK,
                                       NCO_STG_CODE_FREQ, NCO_STG_EPOCH, NCO_STG_START_LO,
                                       NCO_STG_START_HI};
  assign is_shadow = reg_offset inside {NCO_SHD_B1C_FREQ, NCO_SHD_B1I_FREQ, NCO_SHD_CODE_FREQ,
                                      NCO_SHD_SLEW_RATE, NCO_SHD_SLEW_COUNT, NCO_SHD_STEP};
  assign is_start = reg_offset == NCO_START;
  assign is_status = reg_offset == NCO_STATUS;
  assign is_commit = reg_offset == NCO_COMMIT;
  assign is_live = reg_offset inside {NCO_B1C_PHASE, NCO_B1C_CYCLES, NCO_B1C_FREQ, NCO_B1I_PHASE,
                                    NCO_B1I_CYCLES, NCO_B1I_FREQ, NCO_CODE_FRAC, NCO_CODE_TICK,
                                    NCO_CODE_FREQ, NCO_EPOCH};

  // An address past the last channel is refused
  assign mapped = (channel < CHAN_W'(NUM_CHANNELS)) &&
      (is_staging || is_shadow || is_start || is_status || is_commit || is_live);
  assign read_only = is_status || is_live;

  assign go_bit = wdata_q[START_GO_BIT];
  assign stop_bit = wdata_q[START_STOP_BIT];
  assign fields = wdata_q[COMMIT_FIELDS_LSB+:NUM_FIELDS];
  assign commit_gen = wdata_q[COMMIT_GEN_LSB+:GEN_W];
  assign channel_running = run_sel == RUN_RUNNING;
  assign slew_magnitude = wdata_q[FREQ_W-1] ? (~wdata_q + 1'b1) : wdata_q;
  assign slew_refused = (reg_offset == NCO_SHD_SLEW_RATE) && (slew_magnitude > (f_tick >> 1));
  assign snap_hit = snap_valid_q && (snap_q.channel == channel) && (reg_offset != NCO_B1C_PHASE);

  // Refused values, where a START must set exactly one of GO and STOP
  assign refused = slew_refused || (is_start && (go_bit == stop_bit)) ||
      (is_commit && ((fields == '0) || !channel_running));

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
    case (reg_offset)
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
    case (reg_offset)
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

  assign read_data = is_live ? live_value : read_value;

  // A GO waits for the start checks, and a live read without a snapshot of
  // its channel waits for the context read
  assign go_take = write_ok && is_start && go_bit;
  assign snap_take = access && !error && !write_q && is_live && !snap_hit;
  assign hold = write_q ? (is_start && go_bit) : (is_live && !snap_hit);

  assign held_done = ((state_q == REGS_GO) && go_done) || (state_q == REGS_LIVE);
  assign held_error = (state_q == REGS_GO) && go_refused;
  assign held_data = (state_q == REGS_LIVE) ? live_value : '0;

  // Held accesses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= REGS_IDLE;
      snap_valid_q <= 1'b0;
    end else begin
      case (state_q)
        REGS_IDLE: begin
          if (go_take) begin
            state_q <= REGS_GO;
          end else if (snap_take) begin
            state_q <= REGS_SNAP;
          end
        end

        REGS_GO: begin
          if (go_done) begin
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
          state_q <= REGS_IDLE;
        end

        default: begin
          state_q <= REGS_IDLE;
        end
      endcase
    end
  end

  // Staging registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staging_q <= '0;
    end else if (write_ok && is_staging) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (channel == CHAN_W'(c)) begin
          case (reg_offset)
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
  assign stop_valid = write_ok && is_start && stop_bit;
  assign stop_channel = channel;

  // A GO takes a copy of the staging registers, held until the checks are done
  assign go_valid = state_q == REGS_GO;
  assign go_channel = channel;
  assign go_staging = staging;

  assign shd_wr_en = write_ok && is_shadow;
  assign shd_wr_channel = channel;
  assign shd_wr_data = wdata_q;

  always_comb begin
    case (reg_offset)
      NCO_SHD_B1C_FREQ: shd_wr_register = SHD_B1C_FREQ;
      NCO_SHD_B1I_FREQ: shd_wr_register = SHD_B1I_FREQ;
      NCO_SHD_CODE_FREQ: shd_wr_register = SHD_CODE_FREQ;
      NCO_SHD_SLEW_RATE: shd_wr_register = SHD_SLEW_RATE;
      NCO_SHD_SLEW_COUNT: shd_wr_register = SHD_SLEW_COUNT;
      default: shd_wr_register = SHD_STEP;
    endcase
  end

  // A commit for another generation is dropped with an OKAY and counted
  assign commit_valid   = write_ok && is_commit && (commit_gen == gen_sel);
  assign commit_stale   = write_ok && is_commit && (commit_gen != gen_sel);
  assign commit_channel = channel;
  assign commit_fields  = fields;

  // Snapshot read
  always_comb begin
    ctx_rd_en = '0;
    if (state_q == REGS_SNAP) begin
      ctx_rd_en[lane] = 1'b1;
    end
  end

  assign ctx_rd_slot = slot;

endmodule

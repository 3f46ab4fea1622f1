// NCO register window, 256 bytes a channel. Staging and shadow registers are
// flops here and in the shadow unit. The request is registered once before the
// slave cell decodes it, so the earliest answer comes two cycles after the
// request. A GO hands a copy of the channel's staging registers to the start
// checks and is held until they are done. A read of NCO_B1C_PHASE snapshots
// the live entry through a free read cycle into the staging register, which
// answers that channel's live reads and is copied, five 64-bit rows over the
// following cycles, into the channel's own rows of the snapshot RAM. Live
// reads of any other channel with a snapshot are answered from its rows.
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

  // Snapshot RAM, two live registers a row in address order
  localparam int unsigned LIVE_WORDS = 10;
  localparam int unsigned LIVE_INDEX_W = $clog2(LIVE_WORDS);
  localparam int unsigned WORDS_PER_ROW = 2;
  localparam int unsigned ROWS_PER_CHANNEL = LIVE_WORDS / WORDS_PER_ROW;
  localparam int unsigned ROW_W = $clog2(ROWS_PER_CHANNEL);
  localparam int unsigned SNAP_DEPTH = NUM_CHANNELS * ROWS_PER_CHANNEL;
  localparam int unsigned SNAP_ADDR_W = $clog2(SNAP_DEPTH);
  localparam int unsigned SNAP_ROW_W = WORDS_PER_ROW * REG_DATA_W;

  typedef enum logic [2:0] {
    REGS_IDLE = 3'd0,
    REGS_GO   = 3'd1,
    REGS_SNAP = 3'd2,
    REGS_LIVE = 3'd3,
    REGS_RAM  = 3'd4
  } regs_e;

  // Live values of one channel, as taken by a snapshot, indexed by offset
  typedef reg_data_t [LIVE_WORDS-1:0] snapshot_t;

  regs_e state_q;
  logic stage_valid_q;
  logic write_q;
  reg_addr_t addr_q;
  reg_data_t wdata_q;
  logic [REG_STRB_W-1:0] wstrb_q;
  logic [CHAN_W-1:0] channel;
  reg_addr_t reg_offset;

  staging_t [NUM_CHANNELS-1:0] staging_q;
  logic [NUM_CHANNELS-1:0] snap_valid_q;
  logic [CHAN_W-1:0] snap_channel_q;
  snapshot_t snap_q;
  logic row_busy_q;
  logic [ROW_W-1:0] row_q;
  logic [SNAP_ADDR_W-1:0] row_addr_q;

  run_e run_sel;
  logic [GEN_W-1:0] gen_sel;
  logic late_sel;
  logic slewing_sel;
  fields_t pending_sel;
  logic snap_valid_sel;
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
  logic is_snap_read;
  logic staged_hit;
  logic ram_hit;
  logic snap_load;
  logic [LIVE_INDEX_W-1:0] live_index;
  logic [SNAP_ADDR_W-1:0] channel_base;
  reg_data_t read_value;
  reg_data_t status;
  reg_data_t live_value;
  reg_data_t read_data;
  logic [1:0] run_code;
  logic go_take;
  logic snap_take;
  logic ram_take;
  logic hold;
  logic held_done;
  logic held_error;
  reg_data_t held_data;

  // Snapshot RAM ports
  logic ram_wr_enable;
  logic [SNAP_ADDR_W-1:0] ram_wr_addr;
  logic [SNAP_ROW_W-1:0] ram_wr_data;
  logic ram_rd_enable;
  logic [SNAP_ADDR_W-1:0] ram_rd_addr;
  logic [SNAP_ROW_W-1:0] ram_rd_data;
  reg_data_t ram_value;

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
    snap_valid_sel = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (channel == CHAN_W'(c)) begin
        staging = staging_q[c];
        shadow = host_shadow[c];
        run_sel = run_state[c];
        gen_sel = gen[c];
        late_sel = start_late[c];
        slewing_sel = slewing[c];
        pending_sel = pending_fields[c];
        snap_valid_sel = snap_valid_q[c];
      end
    end
  end

  always_comb begin
    rd_grant_sel = 1'b0;
    rd_snap_sel  = '0;
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      if (lane == ENGINE_W'(e)) begin
        rd_grant_sel = ctx_rd_grant[e];
        rd_snap_sel[0] = ctx_rd_data[e].b1c.phase;
        rd_snap_sel[1] = ctx_rd_data[e].b1c.cycles;
        rd_snap_sel[2] = ctx_rd_data[e].b1c.freq;
        rd_snap_sel[3] = ctx_rd_data[e].b1i.phase;
        rd_snap_sel[4] = ctx_rd_data[e].b1i.cycles;
        rd_snap_sel[5] = ctx_rd_data[e].b1i.freq;
        rd_snap_sel[6] = ctx_rd_data[e].frac;
        rd_snap_sel[7] = REG_DATA_W'(ctx_rd_data[e].tick);
        rd_snap_sel[8] = ctx_rd_data[e].code_freq;
        rd_snap_sel[9] = REG_DATA_W'(ctx_rd_data[e].epoch);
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

  // The staging register answers reads of the channel it holds, and the RAM
  // those of every other channel with a snapshot
  assign is_snap_read = reg_offset == NCO_B1C_PHASE;
  assign staged_hit = snap_valid_sel && (snap_channel_q == channel) && !is_snap_read;
  assign ram_hit = snap_valid_sel && (snap_channel_q != channel) && !is_snap_read;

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

  // Live values from the staging register
  assign live_index = LIVE_INDEX_W'((reg_offset - NCO_B1C_PHASE) >> 2);

  always_comb begin
    live_value = '0;
    for (int unsigned w = 0; w < LIVE_WORDS; w++) begin
      if (live_index == LIVE_INDEX_W'(w)) begin
        live_value = snap_q[w];
      end
    end
  end

  assign ram_value = live_index[0] ? ram_rd_data[REG_DATA_W+:REG_DATA_W] :
      ram_rd_data[REG_DATA_W-1:0];

  assign read_data = is_live ? live_value : read_value;

  // A GO waits for the start checks, a live read without a snapshot of its
  // channel waits for the context read, and one from the RAM for its row
  assign go_take = write_ok && is_start && go_bit;
  assign snap_take = access && !error && !write_q && is_live && !staged_hit && !ram_hit;
  assign ram_take = access && !error && !write_q && is_live && ram_hit;
  assign hold = write_q ? (is_start && go_bit) : (is_live && !staged_hit);

  assign held_done = ((state_q == REGS_GO) && go_done) || (state_q == REGS_LIVE) ||
      (state_q == REGS_RAM);
  assign held_error = (state_q == REGS_GO) && go_refused;

  always_comb begin
    case (state_q)
      REGS_LIVE: held_data = live_value;
      REGS_RAM: held_data = ram_value;
      default: held_data = '0;
    endcase
  end

  // Held accesses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= REGS_IDLE;
    end else begin
      case (state_q)
        REGS_IDLE: begin
          if (go_take) begin
            state_q <= REGS_GO;
          end else if (ram_take) begin
            state_q <= REGS_RAM;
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
            state_q <= REGS_LIVE;
          end
        end

        REGS_LIVE: begin
          state_q <= REGS_IDLE;
        end

        REGS_RAM: begin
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

  // Snapshot into the staging register
  assign snap_load = (state_q == REGS_SNAP) && rd_grant_sel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_valid_q <= '0;
      snap_channel_q <= '0;
      snap_q <= '0;
    end else if (snap_load) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (channel == CHAN_W'(c)) begin
          snap_valid_q[c] <= 1'b1;
        end
      end
      snap_channel_q <= channel;
      snap_q <= rd_snap_sel;
    end
  end

  // Row copy of the staging register, one row a cycle after the load
  assign channel_base = SNAP_ADDR_W'(channel * ROWS_PER_CHANNEL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_busy_q <= 1'b0;
      row_q <= '0;
      row_addr_q <= '0;
    end else if (snap_load) begin
      row_busy_q <= 1'b1;
      row_q <= '0;
      row_addr_q <= channel_base;
    end else if (row_busy_q) begin
      row_busy_q <= row_q != ROW_W'(ROWS_PER_CHANNEL - 1);
      row_q <= row_q + 1'b1;
      row_addr_q <= row_addr_q + 1'b1;
    end
  end

  always_comb begin
    ram_wr_data = '0;
    for (int unsigned r = 0; r < ROWS_PER_CHANNEL; r++) begin
      if (row_q == ROW_W'(r)) begin
        ram_wr_data = {snap_q[WORDS_PER_ROW*r+1], snap_q[WORDS_PER_ROW*r]};
      end
    end
  end

  assign ram_wr_enable = row_busy_q;
  assign ram_wr_addr = row_addr_q;

  // A channel's rows are read only while the staging register holds another
  // channel, and the next load waits for the copy, so no read meets a write
  // of its own rows
  assign ram_rd_enable = ram_take;
  assign ram_rd_addr = channel_base + SNAP_ADDR_W'(live_index >> 1);

  lnt_ram_1r1w #(
      .DEPTH(SNAP_DEPTH),
      .WIDTH(SNAP_ROW_W)
  ) u_snap_ram (
      .wr_clk(clk),
      .wr_enable(ram_wr_enable),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_clk(clk),
      .rd_enable(ram_rd_enable),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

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

  // Context read, not before the last row copy is done
  always_comb begin
    ctx_rd_en = '0;
    if ((state_q == REGS_SNAP) && !row_busy_q) begin
      ctx_rd_en[lane] = 1'b1;
    end
  end

  assign ctx_rd_slot = slot;

endmodule

// Channel configuration registers, 32 bytes a channel in the CHCFG window
//
// The registers are flops, because every unit reads its channels' fields in parallel. A write
// with a value that a register refuses changes nothing. Reads take two cycles from a stable
// address, first the channel select and then the field layout.
module lnt_reg_chcfg
  import lnt_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // Address check of an incoming request
    input  reg_addr_t decode_addr,
    output logic      decode_hit,

    // Access to a held request
    input  reg_addr_t addr,
    input  reg_data_t wdata,
    input  logic      write,
    output logic      refused,
    output reg_data_t rdata,

    output chan_cfg_t [NUM_CHANNELS-1:0] chan
);

  localparam int unsigned CH_STRIDE_W = $clog2(CH_STRIDE);
  localparam int unsigned CHAN_FIELD_W = WINDOW_W - CH_STRIDE_W;

  // Field positions
  localparam int unsigned MODE_LSB = 0;
  localparam int unsigned MODE_W = 3;
  localparam int unsigned EPOCHS_LSB = 8;
  localparam int unsigned DUMP_REC_EN_BIT = 16;
  localparam int unsigned SYM_EN_BIT = 17;
  localparam int unsigned SPACING_B1I_LSB = 0;
  localparam int unsigned SPACING_B1C_LSB = 8;
  localparam int unsigned CODES_B1I_LSB = 0;
  localparam int unsigned CODES_PILOT_LSB = 8;
  localparam int unsigned CODES_DATA_LSB = 16;
  localparam int unsigned CODES_SEC_LSB = 24;
  localparam int unsigned PROFILE_PULLIN_LSB = 0;
  localparam int unsigned PROFILE_LOCK_LSB = 4;
  localparam int unsigned PROFILE_COHERENT_LSB = 8;
  localparam int unsigned PROFILE_FREQ_LSB = 12;
  localparam int unsigned TAG_LSB = 0;

  localparam chan_cfg_t CHAN_CFG_RESET = '{
      mode: MODE_OFF,
      epochs: EPOCHS_W'(1),
      dump_rec_en: 1'b0,
      sym_en: 1'b0,
      spacing_b1i: SPACING_W'(8),
      spacing_b1c: SPACING_W'(4),
      code_b1i: '0,
      code_pilot: '0,
      code_data: '0,
      code_sec: '0,
      profile_pullin: '0,
      profile_lock: '0,
      profile_coherent: '0,
      profile_freq: '0,
      tag: '0
  };

  chan_cfg_t [NUM_CHANNELS-1:0] chan_cfg;

  logic [CHAN_FIELD_W-1:0] decode_chan;
  reg_addr_t decode_register;
  logic [CHAN_FIELD_W-1:0] access_chan;
  reg_addr_t access_register;

  logic mode_refused;
  logic spacing_refused;

  chan_cfg_t chan_select;
  chan_cfg_t read_chan;
  reg_addr_t read_register;

  // Address check
  assign decode_chan = decode_addr[WINDOW_W-1:$clog2(CH_STRIDE)];
  assign decode_register = decode_addr & (CH_STRIDE - 20'h1);
  assign decode_hit = (decode_chan < CHAN_FIELD_W'(NUM_CHANNELS)) &&
      (decode_register inside {CH_MODE, CH_SPACING, CH_CODES, CH_PROFILE, CH_TAG});

  assign access_chan = addr[WINDOW_W-1:$clog2(CH_STRIDE)];
  assign access_register = addr & (CH_STRIDE - 20'h1);

  // Value checks
  always_comb begin
    logic [MODE_W-1:0] mode;
    logic [EPOCHS_W-1:0] epochs;
    logic [SPACING_W-1:0] spacing_b1i;
    logic [SPACING_W-1:0] spacing_b1c;

    mode = wdata[MODE_LSB+:MODE_W];
    epochs = wdata[EPOCHS_LSB+:EPOCHS_W];
    mode_refused = 1'b0;
    if (mode > MODE_W'(MODE_JOINT)) begin
      mode_refused = 1'b1;
    end else if ((epochs == '0) || (epochs > EPOCHS_W'(MAX_EPOCHS))) begin
      mode_refused = 1'b1;
    end else if (mode_has_b1i_data(mode_e'(mode)) && !epochs_divide_20(epochs)) begin
      mode_refused = 1'b1;
    end

    spacing_b1i = wdata[SPACING_B1I_LSB+:SPACING_W];
    spacing_b1c = wdata[SPACING_B1C_LSB+:SPACING_W];
    spacing_refused = (spacing_b1i == '0) || (spacing_b1i > SPACING_W'(SPACING_B1I_MAX)) ||
        (spacing_b1c == '0) || (spacing_b1c > SPACING_W'(SPACING_B1C_MAX));
  end

  assign refused = ((access_register == CH_MODE) && mode_refused) ||
      ((access_register == CH_SPACING) && spacing_refused);

  // Registers
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        chan_cfg[c] <= CHAN_CFG_RESET;
      end
    end else if (write && !refused) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (access_chan == CHAN_FIELD_W'(c)) begin
          case (access_register)
            CH_MODE: begin
              chan_cfg[c].mode <= mode_e'(wdata[MODE_LSB+:MODE_W]);
              chan_cfg[c].epochs <= wdata[EPOCHS_LSB+:EPOCHS_W];
              chan_cfg[c].dump_rec_en <= wdata[DUMP_REC_EN_BIT];
              chan_cfg[c].sym_en <= wdata[SYM_EN_BIT];
            end
            CH_SPACING: begin
              chan_cfg[c].spacing_b1i <= wdata[SPACING_B1I_LSB+:SPACING_W];
              chan_cfg[c].spacing_b1c <= wdata[SPACING_B1C_LSB+:SPACING_W];
            end
            CH_CODES: begin
              chan_cfg[c].code_b1i   <= wdata[CODES_B1I_LSB+:CODE_ENTRY_W];
              chan_cfg[c].code_pilot <= wdata[CODES_PILOT_LSB+:CODE_ENTRY_W];
              chan_cfg[c].code_data  <= wdata[CODES_DATA_LSB+:CODE_ENTRY_W];
              chan_cfg[c].code_sec   <= wdata[CODES_SEC_LSB+:SEC_ENTRY_W];
            end
            CH_PROFILE: begin
              chan_cfg[c].profile_pullin <= wdata[PROFILE_PULLIN_LSB+:PROFILE_W];
              chan_cfg[c].profile_lock <= wdata[PROFILE_LOCK_LSB+:PROFILE_W];
              chan_cfg[c].profile_coherent <= wdata[PROFILE_COHERENT_LSB+:PROFILE_W];
              chan_cfg[c].profile_freq <= wdata[PROFILE_FREQ_LSB+:PROFILE_W];
            end
            CH_TAG: begin
              chan_cfg[c].tag <= wdata[TAG_LSB+:TAG_W];
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  assign chan = chan_cfg;

  // Read, channel select
  always_comb begin
    chan_select = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (access_chan == CHAN_FIELD_W'(c)) begin
        chan_select = chan_cfg[c];
      end
    end
  end

  always_ff @(posedge clk_core) begin
    read_chan <= chan_select;
    read_register <= access_register;
  end

  // Read, field layout
  always_comb begin
    rdata = '0;
    case (read_register)
      CH_MODE: begin
        rdata[MODE_LSB+:MODE_W] = read_chan.mode;
        rdata[EPOCHS_LSB+:EPOCHS_W] = read_chan.epochs;
        rdata[DUMP_REC_EN_BIT] = read_chan.dump_rec_en;
        rdata[SYM_EN_BIT] = read_chan.sym_en;
      end
      CH_SPACING: begin
        rdata[SPACING_B1I_LSB+:SPACING_W] = read_chan.spacing_b1i;
        rdata[SPACING_B1C_LSB+:SPACING_W] = read_chan.spacing_b1c;
      end
      CH_CODES: begin
        rdata[CODES_B1I_LSB+:CODE_ENTRY_W] = read_chan.code_b1i;
        rdata[CODES_PILOT_LSB+:CODE_ENTRY_W] = read_chan.code_pilot;
        rdata[CODES_DATA_LSB+:CODE_ENTRY_W] = read_chan.code_data;
        rdata[CODES_SEC_LSB+:SEC_ENTRY_W] = read_chan.code_sec;
      end
      CH_PROFILE: begin
        rdata[PROFILE_PULLIN_LSB+:PROFILE_W] = read_chan.profile_pullin;
        rdata[PROFILE_LOCK_LSB+:PROFILE_W] = read_chan.profile_lock;
        rdata[PROFILE_COHERENT_LSB+:PROFILE_W] = read_chan.profile_coherent;
        rdata[PROFILE_FREQ_LSB+:PROFILE_W] = read_chan.profile_freq;
      end
      CH_TAG: begin
        rdata[TAG_LSB+:TAG_W] = read_chan.tag;
      end
      default: begin
      end
    endcase
  end

endmodule

// Integrate-and-dump register window: NH code, queue level and the phase
// registers, which the sequencer writes too
module lnt_dump_regs
  import lnt_pkg::*;
#(
    parameter int unsigned LEVEL_W = 6
) (
    input logic clk,
    input logic rst_n,

    lnt_reg_if.slave     reg_bus,
    lnt_phase_wr_if.sink phase_wr,

    input logic [LEVEL_W-1:0] queue_level,

    output logic [MAX_EPOCHS-1:0] nh_code,
    output logic [NUM_CHANNELS-1:0] nh_valid,
    output logic [NUM_CHANNELS-1:0][NH_OFFSET_W-1:0] nh_offset,
    output logic [NUM_CHANNELS-1:0] sec_valid,
    output logic [NUM_CHANNELS-1:0][SEC_OFFSET_W-1:0] sec_offset
);

  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned CHAN_OFFSET_W = 8;

  localparam logic [OFFSET_W-1:0] NH_CODE_OFFSET = 12'h000;
  localparam logic [OFFSET_W-1:0] QUEUE_LEVEL_OFFSET = 12'h004;
  localparam logic [OFFSET_W-CHAN_OFFSET_W-1:0] SEC_PHASE_PAGE = 4'h1;
  localparam logic [OFFSET_W-CHAN_OFFSET_W-1:0] NH_PHASE_PAGE = 4'h2;

  localparam logic [MAX_EPOCHS-1:0] NH_CODE_RESET = 20'h72B20;
  localparam int unsigned NH_OFFSET_MAX = MAX_EPOCHS - 1;
  localparam int unsigned SEC_OFFSET_MAX = 1799;

  localparam int unsigned VALID_BIT = 31;

  typedef struct packed {
    logic valid;
    logic [REG_DATA_W-2-SEC_OFFSET_W:0] reserved;
    logic [SEC_OFFSET_W-1:0] offset;
  } sec_phase_reg_t;

  typedef struct packed {
    logic valid;
    logic [REG_DATA_W-2-NH_OFFSET_W:0] reserved;
    logic [NH_OFFSET_W-1:0] offset;
  } nh_phase_reg_t;

  logic [OFFSET_W-1:0] offset;
  logic [CHAN_W-1:0] channel;
  logic channel_ok;

  logic hit_nh_code;
  logic hit_queue_level;
  logic hit_sec_phase;
  logic hit_nh_phase;
  logic mapped;
  logic read_only;
  logic refused;
  logic write_ok;

  logic write_valid;
  logic [SEC_OFFSET_W-1:0] write_sec_offset;
  logic [NH_OFFSET_W-1:0] write_nh_offset;
  logic host_sec_write;
  logic host_nh_write;
  logic seq_sec_write;
  logic seq_nh_write;
  logic read_sec_valid;
  logic [SEC_OFFSET_W-1:0] read_sec_offset;
  logic read_nh_valid;
  logic [NH_OFFSET_W-1:0] read_nh_offset;
  reg_data_t read_data;

  // Window signals from the slave cell
  logic access;
  logic error;
  logic request_ok;

  lnt_reg_slave #(
      .BASE(DUMP_BASE),
      .OFFSET_W(OFFSET_W)
  ) u_slave (
      .clk(clk),
      .rst_n(rst_n),
      .reg_bus(reg_bus),
      .mapped(mapped),
      .read_only(read_only),
      .refused(refused),
      .read_data(read_data),
      .access(access),
      .offset(offset),
      .request_ok(request_ok),
      .error(error),
      .write_ok(write_ok)
  );

  // Decode
  assign channel = offset[2+:CHAN_W];
  assign channel_ok = (offset[CHAN_OFFSET_W-1:2] < (CHAN_OFFSET_W - 2)'(NUM_CHANNELS));

  assign hit_nh_code = offset == NH_CODE_OFFSET;
  assign hit_queue_level = offset == QUEUE_LEVEL_OFFSET;
  assign hit_sec_phase = (offset[OFFSET_W-1:CHAN_OFFSET_W] == SEC_PHASE_PAGE) && channel_ok;
  assign hit_nh_phase = (offset[OFFSET_W-1:CHAN_OFFSET_W] == NH_PHASE_PAGE) && channel_ok;

  assign mapped = hit_nh_code || hit_queue_level || hit_sec_phase || hit_nh_phase;
  assign read_only = hit_queue_level;

  // Refused values
  assign write_valid = reg_bus.req_wdata[VALID_BIT];
  assign write_sec_offset = reg_bus.req_wdata[SEC_OFFSET_W-1:0];
  assign write_nh_offset = reg_bus.req_wdata[NH_OFFSET_W-1:0];

  always_comb begin
    refused = 1'b0;
    if (hit_sec_phase) begin
      refused = write_sec_offset > SEC_OFFSET_W'(SEC_OFFSET_MAX);
    end
    if (hit_nh_phase) begin
      refused = write_nh_offset > NH_OFFSET_W'(NH_OFFSET_MAX);
    end
  end

  // Phase writes of the host and of the sequencer
  assign host_sec_write = write_ok && hit_sec_phase;
  assign host_nh_write = write_ok && hit_nh_phase;
  assign seq_sec_write = phase_wr.valid && !phase_wr.nh;
  assign seq_nh_write = phase_wr.valid && phase_wr.nh;

  // Writable registers. A host write to a phase register wins over a
  // sequencer write to the same register in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nh_code <= NH_CODE_RESET;
      nh_valid <= '0;
      nh_offset <= '0;
      sec_valid <= '0;
      sec_offset <= '0;
    end else begin
      if (write_ok && hit_nh_code) begin
        nh_code <= reg_bus.req_wdata[MAX_EPOCHS-1:0];
      end
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (host_sec_write && (channel == CHAN_W'(c))) begin
          sec_valid[c]  <= write_valid;
          sec_offset[c] <= write_sec_offset;
        end else if (seq_sec_write && (phase_wr.channel == CHAN_W'(c))) begin
          sec_valid[c]  <= phase_wr.phase_valid;
          sec_offset[c] <= phase_wr.offset;
        end
        if (host_nh_write && (channel == CHAN_W'(c))) begin
          nh_valid[c]  <= write_valid;
          nh_offset[c] <= write_nh_offset;
        end else if (seq_nh_write && (phase_wr.channel == CHAN_W'(c))) begin
          nh_valid[c]  <= phase_wr.phase_valid;
          nh_offset[c] <= phase_wr.offset[NH_OFFSET_W-1:0];
        end
      end
    end
  end

  // Phase registers of the addressed channel
  always_comb begin
    read_sec_valid  = 1'b0;
    read_sec_offset = '0;
    read_nh_valid   = 1'b0;
    read_nh_offset  = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (channel == CHAN_W'(c)) begin
        read_sec_valid  = sec_valid[c];
        read_sec_offset = sec_offset[c];
        read_nh_valid   = nh_valid[c];
        read_nh_offset  = nh_offset[c];
      end
    end
  end

  // Read data
  always_comb begin
    read_data = '0;
    if (hit_nh_code) begin
      read_data = REG_DATA_W'(nh_code);
    end
    if (hit_queue_level) begin
      read_data = REG_DATA_W'(queue_level);
    end
    if (hit_sec_phase) begin
      read_data = sec_phase_reg_t'{valid: read_sec_valid, offset: read_sec_offset, default: '0};
    end
    if (hit_nh_phase) begin
      read_data = nh_phase_reg_t'{valid: read_nh_valid, offset: read_nh_offset, default: '0};
    end
  end

endmodule

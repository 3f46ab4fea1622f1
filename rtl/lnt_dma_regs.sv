// DMA register window: ring settings, pointers and status, the AXI settings and
// the record FIFO's peak level
module lnt_dma_regs
  import lnt_pkg::*;
  import lnt_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lnt_reg_if.slave reg_bus,

    // Settings
    output logic      [NUM_RINGS-1:0] ring_en,
    output addr_t     [NUM_RINGS-1:0] ring_base,
    output ring_ptr_t [NUM_RINGS-1:0] ring_size,
    output ring_ptr_t [NUM_RINGS-1:0] ring_rptr,
    output ring_ptr_t [NUM_RINGS-1:0] ring_thresh,
    output logic      [  CACHE_W-1:0] axi_cache,
    output logic      [   PROT_W-1:0] axi_prot,
    output beats_t                    burst_limit,

    // Writes that act on ring state, pulses in the cycle of the write
    output logic [NUM_RINGS-1:0] enable_rise,
    output logic [NUM_RINGS-1:0] err_clear,
    output logic [NUM_RINGS-1:0] full_clear,
    output logic                 peak_clear,

    // Ring state
    input ring_ptr_t [NUM_RINGS-1:0] ring_wptr,
    input logic      [NUM_RINGS-1:0] ring_err,
    input logic      [NUM_RINGS-1:0] ring_full,
    input logic      [NUM_RINGS-1:0] ring_busy,

    // Record FIFO
    input fifo_level_t fifo_peak
);

  localparam int unsigned RING_BLOCK_W = 6;
  localparam int unsigned REG_SEL_W = 3;
  localparam int unsigned BASE_HI_W = ADDR_W - REG_DATA_W;
  localparam int unsigned BASE_ALIGN_W = WORD_BYTES_LOG2;

  localparam logic [WINDOW_W-1:0] AXI_CFG_OFFSET = 12'h100;
  localparam logic [WINDOW_W-1:0] FIFO_PEAK_OFFSET = 12'h104;
  localparam axi_cfg_t AXI_CFG_RESET = axi_cfg_t'{max_len: 4'hF, prot: 3'h0, cache: 4'h3};

  // Registers of a ring block, in address order
  typedef enum logic [REG_SEL_W-1:0] {
    RING_BASE_LO = 3'd0,
    RING_BASE_HI = 3'd1,
    RING_SIZE    = 3'd2,
    RING_WPTR    = 3'd3,
    RING_RPTR    = 3'd4,
    RING_CTRL    = 3'd5,
    RING_STATUS  = 3'd6,
    RING_THRESH  = 3'd7
  } ring_reg_e;

  typedef struct packed {
    logic [REG_DATA_W-4:0] reserved;
    logic busy;
    logic full;
    logic err;
  } status_reg_t;

  localparam int unsigned STATUS_ERR = 0;
  localparam int unsigned STATUS_FULL = 1;

  localparam int unsigned AXI_CFG_W = 12;
  localparam int unsigned AXI_CACHE_LSB = 0;
  localparam int unsigned AXI_PROT_LSB = 4;
  localparam int unsigned AXI_MAX_LEN_LSB = 8;

  typedef struct packed {
    logic [REG_DATA_W-AXI_CFG_W-1:0] reserved_high;
    logic [AXI_LEN_FIELD_W-1:0] max_len;
    logic reserved_low;
    logic [PROT_W-1:0] prot;
    logic [CACHE_W-1:0] cache;
  } axi_cfg_reg_t;

  axi_cfg_t axi_cfg;

  logic [WINDOW_W-1:0] offset;
  logic hit_ring;
  logic hit_axi_cfg;
  logic hit_fifo_peak;
  ring_t ring;
  ring_reg_e ring_reg;
  logic ring_enabled;
  logic mapped;
  logic refused;
  logic read_only;
  logic write_ok;

  ring_ptr_t write_ptr_value;
  axi_cfg_reg_t read_axi_cfg;
  reg_data_t read_data;

  // Window signals from the slave cell
  logic access;
  logic error;
  logic request_ok;

  lnt_reg_slave #(
      .BASE(DMA_BASE),
      .OFFSET_W(WINDOW_W)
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
  // Ring blocks hold eight registers in the lower half of each 0x40 bytes
  assign hit_ring = (offset[WINDOW_W-1:RING_BLOCK_W+RING_W] == '0) &&
      (offset[RING_BLOCK_W-1] == 1'b0);
  assign hit_axi_cfg = offset == AXI_CFG_OFFSET;
  assign hit_fifo_peak = offset == FIFO_PEAK_OFFSET;
  assign mapped = hit_ring || hit_axi_cfg || hit_fifo_peak;
  assign ring = offset[RING_BLOCK_W+:RING_W];
  assign ring_reg = ring_reg_e'(offset[2+:REG_SEL_W]);
  assign ring_enabled = ring_en[ring];

  // Refused values
  assign write_ptr_value = reg_bus.req_wdata[RING_PTR_W-1:0];

  always_comb begin
    refused = 1'b0;
    if (hit_ring) begin
      case (ring_reg)
        RING_BASE_LO: refused = ring_enabled || (reg_bus.req_wdata[BASE_ALIGN_W-1:0] != '0);
        RING_BASE_HI: refused = ring_enabled;
        RING_SIZE: refused = ring_enabled || (write_ptr_value < RING_PTR_W'(RING_SIZE_MIN));
        RING_RPTR: refused = write_ptr_value >= ring_size[ring];
        default: refused = 1'b0;
      endcase
    end
  end

  assign read_only = hit_ring && (ring_reg == RING_WPTR);

  // Ring settings
  always_comb begin
    enable_rise = '0;
    err_clear   = '0;
    full_clear  = '0;
    if (write_ok && hit_ring) begin
      if (ring_reg == RING_CTRL) begin
        enable_rise[ring] = reg_bus.req_wdata[0] && !ring_en[ring];
      end
      if (ring_reg == RING_STATUS) begin
        err_clear[ring]  = reg_bus.req_wdata[STATUS_ERR];
        full_clear[ring] = reg_bus.req_wdata[STATUS_FULL];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_en   <= '0;
      ring_base <= '0;
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        ring_size[r] <= RING_PTR_W'(RING_SIZE_MIN);
      end
      ring_rptr   <= '0;
      ring_thresh <= '0;
    end else if (write_ok && hit_ring) begin
      case (ring_reg)
        RING_BASE_LO: ring_base[ring][REG_DATA_W-1:0] <= reg_bus.req_wdata;
        RING_BASE_HI: ring_base[ring][ADDR_W-1:REG_DATA_W] <= reg_bus.req_wdata[BASE_HI_W-1:0];
        RING_SIZE: ring_size[ring] <= write_ptr_value;
        RING_RPTR: ring_rptr[ring] <= write_ptr_value;
        RING_CTRL: begin
          ring_en[ring] <= reg_bus.req_wdata[0];
          if (enable_rise[ring]) begin
            ring_rptr[ring] <= '0;
          end
        end
        RING_THRESH: ring_thresh[ring] <= write_ptr_value;
        default: begin
        end
      endcase
    end
  end

  // Any write restarts the peak level
  assign peak_clear = write_ok && hit_fifo_peak;

  // AXI settings. The burst length limit MAX_LEN + 1 is written beside them,
  // so the planner's burst cut does not begin with an increment.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi_cfg <= AXI_CFG_RESET;
      burst_limit <= beats_t'(AXI_CFG_RESET.max_len) + 1'b1;
    end else if (write_ok && hit_axi_cfg) begin
      axi_cfg <= axi_cfg_t'{
          max_len: reg_bus.req_wdata[AXI_MAX_LEN_LSB+:AXI_LEN_FIELD_W],
          prot: reg_bus.req_wdata[AXI_PROT_LSB+:PROT_W],
          cache: reg_bus.req_wdata[AXI_CACHE_LSB+:CACHE_W]
      };
      burst_limit <= beats_t'(reg_bus.req_wdata[AXI_MAX_LEN_LSB+:AXI_LEN_FIELD_W]) + 1'b1;
    end
  end

  assign axi_cache = axi_cfg.cache;
  assign axi_prot = axi_cfg.prot;

  // Read data
  assign read_axi_cfg = axi_cfg_reg_t'{
          max_len: axi_cfg.max_len,
          prot: axi_cfg.prot,
          cache: axi_cfg.cache,
          default: '0
      };

  always_comb begin
    read_data = '0;
    if (hit_axi_cfg) begin
      read_data = read_axi_cfg;
    end
    if (hit_fifo_peak) begin
      read_data = REG_DATA_W'(fifo_peak);
    end
    if (hit_ring) begin
      case (ring_reg)
        RING_BASE_LO: read_data = ring_base[ring][REG_DATA_W-1:0];
        RING_BASE_HI: read_data = REG_DATA_W'(ring_base[ring][ADDR_W-1:REG_DATA_W]);
        RING_SIZE: read_data = REG_DATA_W'(ring_size[ring]);
        RING_WPTR: read_data = REG_DATA_W'(ring_wptr[ring]);
        RING_RPTR: read_data = REG_DATA_W'(ring_rptr[ring]);
        RING_CTRL: read_data = REG_DATA_W'(ring_en[ring]);
        RING_STATUS: begin
          read_data = status_reg_t'{
              busy: ring_busy[ring],
              full: ring_full[ring],
              err: ring_err[ring],
              default: '0
          };
        end
        default: read_data = REG_DATA_W'(ring_thresh[ring]);
      endcase
    end
  end

endmodule

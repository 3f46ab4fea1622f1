// Register file, address decoder, counters and interrupt of the block
//
// Host accesses arrive from the AXI4-Lite slave one at a time. We decode the window as the request
// is taken, answer refused accesses at once, serve the global registers and the channel
// configuration here, and forward every other window to the unit that owns it. Every refusal,
// ours or a unit's, counts in REG_REFUSED.
module lnt_regs
  import lnt_pkg::*;
#(
    localparam int unsigned AXI_PROT_W = 3,
    localparam int unsigned AXI_RESP_W = 2
) (
    input logic clk_core,
    input logic rst_core_n,

    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input  logic [AXI_PROT_W-1:0] s_axil_awprot,

    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [REG_DATA_W-1:0] s_axil_wdata,
    input  logic [REG_STRB_W-1:0] s_axil_wstrb,

    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [AXI_RESP_W-1:0] s_axil_bresp,

    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr,
    input  logic [AXI_PROT_W-1:0] s_axil_arprot,

    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [REG_DATA_W-1:0] s_axil_rdata,
    output logic [AXI_RESP_W-1:0] s_axil_rresp,

    output logic irq,

    lnt_reg_if.master smp_bus,
    lnt_reg_if.master code_bus,
    lnt_reg_if.master dump_bus,
    lnt_reg_if.master disc_bus,
    lnt_reg_if.master loop_bus,
    lnt_reg_if.master seq_bus,
    lnt_reg_if.master meas_bus,
    lnt_reg_if.master acq_bus,
    lnt_reg_if.master dma_bus,
    lnt_reg_if.master nco_bus,

    lnt_cfg_if.source cfg,
    lnt_event_if.sink events
);

  // Unit windows
  typedef enum logic [3:0] {
    UNIT_SMP,
    UNIT_CODE,
    UNIT_DUMP,
    UNIT_DISC,
    UNIT_LOOP,
    UNIT_SEQ,
    UNIT_MEAS,
    UNIT_ACQ,
    UNIT_DMA,
    UNIT_NCO
  } unit_e;

  localparam int unsigned NUM_UNITS = 10;
  localparam reg_addr_t UNIT_WINDOW_SIZE = 20'h1 << WINDOW_W;

  // Registers served here
  typedef enum logic [3:0] {
    LOCAL_NONE,
    LOCAL_ID,
    LOCAL_VERSION,
    LOCAL_CAPS,
    LOCAL_CTRL,
    LOCAL_STATUS,
    LOCAL_SCRATCH,
    LOCAL_IRQ_STATUS,
    LOCAL_IRQ_ENABLE,
    LOCAL_IRQ_PENDING,
    LOCAL_COUNTER,
    LOCAL_CHCFG
  } local_e;

  typedef enum logic [2:0] {
    REGS_IDLE,
    REGS_LOCAL,
    REGS_LOCAL_READ,
    REGS_FORWARD,
    REGS_WAIT
  } regs_state_e;

  localparam int unsigned COUNTER_IDX_W = $clog2(NUM_COUNTERS);
  localparam int unsigned COUNT_INC_W = 4;
  localparam logic [REG_STRB_W-1:0] STRB_FULL = '1;

  // Field positions
  localparam int unsigned CAPS_ENGINES_LSB = 8;
  localparam int unsigned CAPS_SLOTS_LSB = 12;
  localparam int unsigned STATUS_SMP_READY = 0;
  localparam int unsigned STATUS_SMP_FLUSHING = 1;
  localparam int unsigned GLOBAL_CTRL_W = $bits(global_ctrl_t);

  localparam reg_data_t CAPS_VALUE = reg_data_t'(NUM_CHANNELS |
      (NUM_ENGINES << CAPS_ENGINES_LSB) | (NUM_SLOTS << CAPS_SLOTS_LSB));

  // IRQ status bits that exist: counters 0 to 14 and the events
  localparam logic [NUM_IRQ-1:0] IRQ_COUNTER_MASK = NUM_IRQ'((1 << CNT_RESERVED15) - 1);
  localparam logic [NUM_IRQ-1:0] IRQ_EVENT_MASK = NUM_IRQ'(((1 << NUM_IRQ) - 1) ^
                                                          ((1 << IRQ_HIST_READY) - 1));
  localparam logic [NUM_IRQ-1:0] IRQ_MASK = IRQ_COUNTER_MASK | IRQ_EVENT_MASK;

  lnt_reg_if host_bus ();

  regs_state_e state;

  // Request taken from the host
  logic req_write;
  reg_addr_t req_addr;
  reg_data_t req_wdata;
  local_e req_local;
  logic [NUM_UNITS-1:0] req_unit;
  logic [COUNTER_IDX_W-1:0] req_counter;

  // Decode of the incoming address
  logic dec_error;
  local_e dec_local;
  logic [NUM_UNITS-1:0] dec_unit;
  logic dec_chcfg_hit;
  reg_addr_t dec_offset;
  logic dec_read_only;

  // Unit buses
  logic [NUM_UNITS-1:0] unit_req_valid;
  logic [NUM_UNITS-1:0] unit_req_ready;
  logic [NUM_UNITS-1:0] unit_rsp_valid;
  logic [NUM_UNITS-1:0] unit_rsp_error;
  reg_data_t [NUM_UNITS-1:0] unit_rsp_rdata;
  logic selected_req_ready;
  logic selected_rsp_valid;
  logic selected_rsp_error;
  reg_data_t selected_rsp_rdata;

  // Response to the host
  logic rsp_valid;
  logic rsp_error;
  reg_data_t rsp_rdata;

  // Global registers and configuration
  global_ctrl_t ctrl;
  reg_data_t scratch;
  logic [NUM_IRQ-1:0] irq_status;
  logic [NUM_IRQ-1:0] irq_enable;
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;
  logic smp_ready;
  logic smp_flushing;

  // Counters
  logic [COUNT_INC_W-1:0] counter_inc[NUM_COUNTERS];
  reg_data_t [NUM_COUNTERS-1:0] counter_value;
  logic [NUM_IRQ-1:0] event_level;

  // Local access
  logic local_write;
  logic chcfg_write;
  logic chcfg_refused;
  logic value_refused;
  reg_data_t chcfg_rdata;
  reg_data_t read_global;
  logic read_from_chcfg;

  lnt_axil_slave u_axil_slave (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .host(host_bus)
  );

  function automatic logic in_window(reg_addr_t addr, reg_addr_t base, reg_addr_t size);
    return (addr >= base) && (addr < base + size);
  endfunction

  // Address decode
  always_comb begin
    dec_unit   = '0;
    dec_local  = LOCAL_NONE;
    dec_offset = host_bus.req_addr & (UNIT_WINDOW_SIZE - 20'h1);

    if (in_window(host_bus.req_addr, GLOBAL_BASE, UNIT_WINDOW_SIZE)) begin
      case (dec_offset)
        REG_ID: dec_local = LOCAL_ID;
        REG_VERSION: dec_local = LOCAL_VERSION;
        REG_CAPS: dec_local = LOCAL_CAPS;
        REG_CTRL: dec_local = LOCAL_CTRL;
        REG_STATUS: dec_local = LOCAL_STATUS;
        REG_SCRATCH: dec_local = LOCAL_SCRATCH;
        REG_IRQ_STATUS: dec_local = LOCAL_IRQ_STATUS;
        REG_IRQ_ENABLE: dec_local = LOCAL_IRQ_ENABLE;
        REG_IRQ_PENDING: dec_local = LOCAL_IRQ_PENDING;
        default: begin
          if (in_window(dec_offset, REG_COUNTER0, reg_addr_t'(NUM_COUNTERS * REG_STRB_W))) begin
            dec_local = LOCAL_COUNTER;
          end
        end
      endcase
    end else if (in_window(host_bus.req_addr, CHCFG_BASE, UNIT_WINDOW_SIZE)) begin
      if (dec_chcfg_hit) begin
        dec_local = LOCAL_CHCFG;
      end
    end else begin
      dec_unit[UNIT_SMP] = in_window(host_bus.req_addr, SMP_BASE, UNIT_WINDOW_SIZE);
      dec_unit[UNIT_CODE] = in_window(host_bus.req_addr, CODE_BASE, UNIT_WINDOW_SIZE) ||
          in_window(host_bus.req_addr, CODE_RAM_BASE, CODE_RAM_SIZE) ||
          in_window(host_bus.req_addr, SEC_RAM_BASE, SEC_RAM_SIZE);
      dec_unit[UNIT_DUMP] = in_window(host_bus.req_addr, DUMP_BASE, UNIT_WINDOW_SIZE);
      dec_unit[UNIT_DISC] = in_window(host_bus.req_addr, DISC_BASE, UNIT_WINDOW_SIZE);
      dec_unit[UNIT_LOOP] = in_window(host_bus.req_addr, LOOP_BASE, UNIT_WINDOW_SIZE);
      dec_unit[UNIT_SEQ] = in_window(host_bus.req_addr, SEQ_BASE, UNIT_WINDOW_SIZE);
      dec_unit[UNIT_MEAS] = in_window(host_bus.req_addr, MEAS_BASE, UNIT_WINDOW_SIZE);
      dec_unit[UNIT_ACQ] = in_window(host_bus.req_addr, ACQ_BASE, UNIT_WINDOW_SIZE);
      dec_unit[UNIT_DMA] = in_window(host_bus.req_addr, DMA_BASE, UNIT_WINDOW_SIZE);
      dec_unit[UNIT_NCO] = in_window(host_bus.req_addr, NCO_BASE, NCO_SIZE);
    end
  end

  assign dec_read_only = (dec_local == LOCAL_ID) || (dec_local == LOCAL_VERSION) ||
      (dec_local == LOCAL_CAPS) || (dec_local == LOCAL_STATUS) || (dec_local == LOCAL_IRQ_PENDING);

  // Refusals known from the address and strobes alone
  always_comb begin
    dec_error = 1'b0;
    if (host_bus.req_addr[$clog2(REG_STRB_W)-1:0] != '0) begin
      dec_error = 1'b1;
    end
    if (host_bus.req_write && (host_bus.req_wstrb != STRB_FULL)) begin
      dec_error = 1'b1;
    end
    if ((dec_unit == '0) && (dec_local == LOCAL_NONE)) begin
      dec_error = 1'b1;
    end
    if (host_bus.req_write && dec_read_only) begin
      dec_error = 1'b1;
    end
  end

  assign host_bus.req_ready = (state == REGS_IDLE);

  // Access sequence
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      state <= REGS_IDLE;
      rsp_valid <= 1'b0;
      rsp_error <= 1'b0;
    end else begin
      rsp_valid <= 1'b0;
      case (state)
        REGS_IDLE: begin
          if (host_bus.req_valid) begin
            if (dec_error) begin
              rsp_valid <= 1'b1;
              rsp_error <= 1'b1;
            end else if (dec_unit != '0) begin
              state <= REGS_FORWARD;
            end else begin
              state <= REGS_LOCAL;
            end
          end
        end
        REGS_LOCAL: begin
          if (req_write) begin
            rsp_valid <= 1'b1;
            rsp_error <= value_refused;
            state <= REGS_IDLE;
          end else begin
            state <= REGS_LOCAL_READ;
          end
        end
        REGS_LOCAL_READ: begin
          rsp_valid <= 1'b1;
          rsp_error <= 1'b0;
          state <= REGS_IDLE;
        end
        REGS_FORWARD: begin
          if (selected_req_ready) begin
            if (selected_rsp_valid) begin
              rsp_valid <= 1'b1;
              rsp_error <= selected_rsp_error;
              state <= REGS_IDLE;
            end else begin
              state <= REGS_WAIT;
            end
          end
        end
        REGS_WAIT: begin
          if (selected_rsp_valid) begin
            rsp_valid <= 1'b1;
            rsp_error <= selected_rsp_error;
            state <= REGS_IDLE;
          end
        end
        default: begin
          state <= REGS_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_core) begin
    if ((state == REGS_IDLE) && host_bus.req_valid) begin
      req_write <= host_bus.req_write;
      req_addr <= host_bus.req_addr;
      req_wdata <= host_bus.req_wdata;
      req_local <= dec_local;
      req_unit <= dec_unit;
      req_counter <= dec_offset[$clog2(REG_STRB_W)+:COUNTER_IDX_W];
    end
  end

  always_ff @(posedge clk_core) begin
    case (state)
      REGS_LOCAL_READ: begin
        rsp_rdata <= read_from_chcfg ? chcfg_rdata : read_global;
      end
      REGS_FORWARD, REGS_WAIT: begin
        rsp_rdata <= (req_write || selected_rsp_error) ? '0 : selected_rsp_rdata;
      end
      default: begin
        rsp_rdata <= '0;
      end
    endcase
  end

  assign host_bus.rsp_valid = rsp_valid;
  assign host_bus.rsp_error = rsp_error;
  assign host_bus.rsp_rdata = rsp_rdata;

  // Unit forwarding
  always_comb begin
    for (int unsigned u = 0; u < NUM_UNITS; u++) begin
      unit_req_valid[u] = (state == REGS_FORWARD) && req_unit[u];
    end
    selected_req_ready = |(unit_req_ready & req_unit);
    selected_rsp_valid = |(unit_rsp_valid & req_unit);
    selected_rsp_error = |(unit_rsp_error & req_unit);
    selected_rsp_rdata = '0;
    for (int unsigned u = 0; u < NUM_UNITS; u++) begin
      selected_rsp_rdata |= unit_rsp_rdata[u] & {REG_DATA_W{req_unit[u]}};
    end
  end

  assign smp_bus.req_valid = unit_req_valid[UNIT_SMP];
  assign smp_bus.req_write = req_write;
  assign smp_bus.req_addr = req_addr;
  assign smp_bus.req_wdata = req_wdata;
  assign smp_bus.req_wstrb = STRB_FULL;
  assign unit_req_ready[UNIT_SMP] = smp_bus.req_ready;
  assign unit_rsp_valid[UNIT_SMP] = smp_bus.rsp_valid;
  assign unit_rsp_error[UNIT_SMP] = smp_bus.rsp_error;
  assign unit_rsp_rdata[UNIT_SMP] = smp_bus.rsp_rdata;

  assign code_bus.req_valid = unit_req_valid[UNIT_CODE];
  assign code_bus.req_write = req_write;
  assign code_bus.req_addr = req_addr;
  assign code_bus.req_wdata = req_wdata;
  assign code_bus.req_wstrb = STRB_FULL;
  assign unit_req_ready[UNIT_CODE] = code_bus.req_ready;
  assign unit_rsp_valid[UNIT_CODE] = code_bus.rsp_valid;
  assign unit_rsp_error[UNIT_CODE] = code_bus.rsp_error;
  assign unit_rsp_rdata[UNIT_CODE] = code_bus.rsp_rdata;

  assign dump_bus.req_valid = unit_req_valid[UNIT_DUMP];
  assign dump_bus.req_write = req_write;
  assign dump_bus.req_addr = req_addr;
  assign dump_bus.req_wdata = req_wdata;
  assign dump_bus.req_wstrb = STRB_FULL;
  assign unit_req_ready[UNIT_DUMP] = dump_bus.req_ready;
  assign unit_rsp_valid[UNIT_DUMP] = dump_bus.rsp_valid;
  assign unit_rsp_error[UNIT_DUMP] = dump_bus.rsp_error;
  assign unit_rsp_rdata[UNIT_DUMP] = dump_bus.rsp_rdata;

  assign disc_bus.req_valid = unit_req_valid[UNIT_DISC];
  assign disc_bus.req_write = req_write;
  assign disc_bus.req_addr = req_addr;
  assign disc_bus.req_wdata = req_wdata;
  assign disc_bus.req_wstrb = STRB_FULL;
  assign unit_req_ready[UNIT_DISC] = disc_bus.req_ready;
  assign unit_rsp_valid[UNIT_DISC] = disc_bus.rsp_valid;
  assign unit_rsp_error[UNIT_DISC] = disc_bus.rsp_error;
  assign unit_rsp_rdata[UNIT_DISC] = disc_bus.rsp_rdata;

  assign loop_bus.req_valid = unit_req_valid[UNIT_LOOP];
  assign loop_bus.req_write = req_write;
  assign loop_bus.req_addr = req_addr;
  assign loop_bus.req_wdata = req_wdata;
  assign loop_bus.req_wstrb = STRB_FULL;
  assign unit_req_ready[UNIT_LOOP] = loop_bus.req_ready;
  assign unit_rsp_valid[UNIT_LOOP] = loop_bus.rsp_valid;
  assign unit_rsp_error[UNIT_LOOP] = loop_bus.rsp_error;
  assign unit_rsp_rdata[UNIT_LOOP] = loop_bus.rsp_rdata;

  assign seq_bus.req_valid = unit_req_valid[UNIT_SEQ];
  assign seq_bus.req_write = req_write;
  assign seq_bus.req_addr = req_addr;
  assign seq_bus.req_wdata = req_wdata;
  assign seq_bus.req_wstrb = STRB_FULL;
  assign unit_req_ready[UNIT_SEQ] = seq_bus.req_ready;
  assign unit_rsp_valid[UNIT_SEQ] = seq_bus.rsp_valid;
  assign unit_rsp_error[UNIT_SEQ] = seq_bus.rsp_error;
  assign unit_rsp_rdata[UNIT_SEQ] = seq_bus.rsp_rdata;

  assign meas_bus.req_valid = unit_req_valid[UNIT_MEAS];
  assign meas_bus.req_write = req_write;
  assign meas_bus.req_addr = req_addr;
  assign meas_bus.req_wdata = req_wdata;
  assign meas_bus.req_wstrb = STRB_FULL;
  assign unit_req_ready[UNIT_MEAS] = meas_bus.req_ready;
  assign unit_rsp_valid[UNIT_MEAS] = meas_bus.rsp_valid;
  assign unit_rsp_error[UNIT_MEAS] = meas_bus.rsp_error;
  assign unit_rsp_rdata[UNIT_MEAS] = meas_bus.rsp_rdata;

  assign acq_bus.req_valid = unit_req_valid[UNIT_ACQ];
  assign acq_bus.req_write = req_write;
  assign acq_bus.req_addr = req_addr;
  assign acq_bus.req_wdata = req_wdata;
  assign acq_bus.req_wstrb = STRB_FULL;
  assign unit_req_ready[UNIT_ACQ] = acq_bus.req_ready;
  assign unit_rsp_valid[UNIT_ACQ] = acq_bus.rsp_valid;
  assign unit_rsp_error[UNIT_ACQ] = acq_bus.rsp_error;
  assign unit_rsp_rdata[UNIT_ACQ] = acq_bus.rsp_rdata;

  assign dma_bus.req_valid = unit_req_valid[UNIT_DMA];
  assign dma_bus.req_write = req_write;
  assign dma_bus.req_addr = req_addr;
  assign dma_bus.req_wdata = req_wdata;
  assign dma_bus.req_wstrb = STRB_FULL;
  assign unit_req_ready[UNIT_DMA] = dma_bus.req_ready;
  assign unit_rsp_valid[UNIT_DMA] = dma_bus.rsp_valid;
  assign unit_rsp_error[UNIT_DMA] = dma_bus.rsp_error;
  assign unit_rsp_rdata[UNIT_DMA] = dma_bus.rsp_rdata;

  assign nco_bus.req_valid = unit_req_valid[UNIT_NCO];
  assign nco_bus.req_write = req_write;
  assign nco_bus.req_addr = req_addr;
  assign nco_bus.req_wdata = req_wdata;
  assign nco_bus.req_wstrb = STRB_FULL;
  assign unit_req_ready[UNIT_NCO] = nco_bus.req_ready;
  assign unit_rsp_valid[UNIT_NCO] = nco_bus.rsp_valid;
  assign unit_rsp_error[UNIT_NCO] = nco_bus.rsp_error;
  assign unit_rsp_rdata[UNIT_NCO] = nco_bus.rsp_rdata;

  // Channel configuration
  assign chcfg_write = (state == REGS_LOCAL) && req_write && (req_local == LOCAL_CHCFG);
  assign value_refused = (req_local == LOCAL_CHCFG) && chcfg_refused;
  assign local_write = (state == REGS_LOCAL) && req_write && !value_refused;

  lnt_reg_chcfg u_chcfg (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .decode_addr(host_bus.req_addr),
      .decode_hit(dec_chcfg_hit),
      .addr(req_addr),
      .wdata(req_wdata),
      .write(chcfg_write),
      .refused(chcfg_refused),
      .rdata(chcfg_rdata),
      .chan(cfg.chan)
  );

  // Global registers
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      ctrl <= '0;
      scratch <= '0;
      irq_enable <= '0;
    end else if (local_write) begin
      if (req_local == LOCAL_CTRL) begin
        ctrl <= global_ctrl_t'(req_wdata[GLOBAL_CTRL_W-1:0]);
      end
      if (req_local == LOCAL_SCRATCH) begin
        scratch <= req_wdata;
      end
      if (req_local == LOCAL_IRQ_ENABLE) begin
        irq_enable <= req_wdata[NUM_IRQ-1:0] & IRQ_MASK;
      end
    end
  end

  assign cfg.ctrl = ctrl;
  assign cfg.gap = irq_status[{1'b0, CNT_SAMPLE_GAP}];

  // Event inputs
  // Every input is registered here first, so the units' event logic and our counter adders sit
  // in different cycles.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      for (int unsigned n = 0; n < NUM_COUNTERS; n++) begin
        counter_inc[n] <= '0;
      end
      event_level <= '0;
      smp_ready <= 1'b0;
      smp_flushing <= 1'b0;
    end else begin
      counter_inc[CNT_FIFO_OVERFLOW] <= COUNT_INC_W'(events.fifo_overflow);
      counter_inc[CNT_SAMPLE_GAP] <= COUNT_INC_W'(events.sample_gap);
      counter_inc[CNT_CHIP_UNDERRUN] <= COUNT_INC_W'(events.chip_underrun);
      counter_inc[CNT_PSUM_OVERFLOW] <= COUNT_INC_W'(events.psum_overflow);
      counter_inc[CNT_DUMPQ_OVERFLOW] <= COUNT_INC_W'(events.dumpq_overflow);
      counter_inc[CNT_LATE_UPDATE] <= COUNT_INC_W'(events.late_update);
      counter_inc[CNT_STALE_DROP] <= COUNT_INC_W'(events.stale_drop_nco) +
          COUNT_INC_W'(events.stale_drop_dump) + COUNT_INC_W'(events.stale_drop_loop);
      counter_inc[CNT_MEAS_OVERRUN] <= COUNT_INC_W'(events.meas_overrun);
      counter_inc[CNT_RECFIFO_OVERFLOW] <= COUNT_INC_W'(events.recfifo_overflow);
      counter_inc[CNT_MEAS_RING_FULL] <= COUNT_INC_W'(events.meas_ring_full);
      counter_inc[CNT_SYM_RING_FULL] <= COUNT_INC_W'(events.sym_ring_full);
      counter_inc[CNT_DMA_RESP_ERR] <= COUNT_INC_W'(events.dma_resp_err);
      counter_inc[CNT_BLANKED] <= COUNT_INC_W'(events.blanked);
      counter_inc[CNT_REG_REFUSED] <= COUNT_INC_W'(rsp_valid && rsp_error);
      counter_inc[CNT_ACQ_REFUSED] <= COUNT_INC_W'(events.acq_refused);
      counter_inc[CNT_RESERVED15] <= '0;

      event_level <= '0;
      event_level[IRQ_HIST_READY] <= events.hist_ready;
      event_level[IRQ_TIME_MARK] <= events.time_mark;
      event_level[IRQ_MEAS_EPOCH] <= events.meas_epoch;
      event_level[IRQ_CHAN_EVENT] <= events.chan_event;
      event_level[IRQ_ACQ_DONE] <= events.acq_done;
      event_level[IRQ_MEAS_RING_THR] <= events.meas_ring_thr;
      event_level[IRQ_SYM_RING_THR] <= events.sym_ring_thr;

      smp_ready <= events.smp_ready;
      smp_flushing <= events.smp_flushing;
    end
  end

  // Counters
  for (genvar n = 0; n < NUM_COUNTERS; n++) begin : g_counter
    if (n == 15) begin : g_reserved
      assign counter_value[n] = '0;
    end else begin : g_count
      logic clear;

      assign clear = local_write && (req_local == LOCAL_COUNTER) &&
          (req_counter == COUNTER_IDX_W'(unsigned'(n)));

      lnt_reg_counter #(
          .WIDTH(COUNTER_W),
          .INC_W(COUNT_INC_W)
      ) u_counter (
          .clk  (clk_core),
          .rst_n(rst_core_n),
          .clear(clear),
          .inc  (counter_inc[n]),
          .value(counter_value[n])
      );
    end
  end

  // Interrupt status
  always_comb begin
    irq_set = event_level & IRQ_EVENT_MASK;
    for (int unsigned n = 0; n < NUM_COUNTERS; n++) begin
      irq_set[n] = (counter_inc[n] != '0) && IRQ_COUNTER_MASK[n];
    end
    irq_clear = '0;
    if (local_write && (req_local == LOCAL_IRQ_STATUS)) begin
      irq_clear = req_wdata[NUM_IRQ-1:0];
    end
  end

  // A set in the cycle of a write-one-to-clear wins, so no event is lost.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      irq_status <= '0;
      irq <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq <= |(irq_status & irq_enable);
    end
  end

  // Read data
  always_ff @(posedge clk_core) begin
    read_from_chcfg <= (req_local == LOCAL_CHCFG);
    case (req_local)
      LOCAL_ID: read_global <= ID_VALUE;
      LOCAL_VERSION: read_global <= VERSION_VALUE;
      LOCAL_CAPS: read_global <= CAPS_VALUE;
      LOCAL_CTRL: read_global <= REG_DATA_W'(ctrl);
      LOCAL_STATUS: begin
        read_global <= '0;
        read_global[STATUS_SMP_READY] <= smp_ready;
        read_global[STATUS_SMP_FLUSHING] <= smp_flushing;
      end
      LOCAL_SCRATCH: read_global <= scratch;
      LOCAL_IRQ_STATUS: read_global <= REG_DATA_W'(irq_status);
      LOCAL_IRQ_ENABLE: read_global <= REG_DATA_W'(irq_enable);
      LOCAL_IRQ_PENDING: read_global <= REG_DATA_W'(irq_status & irq_enable);
      LOCAL_COUNTER: read_global <= counter_value[req_counter];
      default: read_global <= '0;
    endcase
  end

endmodule

// Register file: address decoder and access sequence of the host bus
//
// Host accesses arrive from the AXI4-Lite slave one at a time. We decode the window as the request
// is taken, answer refused accesses at once, serve the global registers and the channel
// configuration here, and forward every other window to the unit that owns it. Every refusal,
// ours or a unit's, counts in REG_REFUSED. A code-SRAM write is answered by the code memory once
// it holds the write, so we keep its write response back until the code memory says the write has
// had the SRAM port. Reads run meanwhile, which is how the host can see HOST_WAITING set.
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
    input logic code_host_waiting,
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

  // Local register groups
  typedef enum logic [1:0] {
    LOCAL_NONE,
    LOCAL_GLOBAL,
    LOCAL_CHCFG
  } local_e;

  typedef enum logic [2:0] {
    REGS_IDLE,
    REGS_LOCAL,
    REGS_LOCAL_READ,
    REGS_FORWARD,
    REGS_WAIT
  } regs_state_e;

  localparam logic [REG_STRB_W-1:0] STRB_FULL = '1;

  lnt_reg_if host_bus ();

  regs_state_e state;

  // Request taken from the host
  logic req_write;
  reg_addr_t req_addr;
  reg_data_t req_wdata;
  local_e req_local;
  logic [NUM_UNITS-1:0] req_unit;
  logic req_sram;

  // Decode of the incoming address
  logic dec_error;
  local_e dec_local;
  logic [NUM_UNITS-1:0] dec_unit;
  logic dec_global_hit;
  logic dec_global_read_only;
  logic dec_chcfg_hit;
  logic dec_sram;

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
  logic forward_done;

  // Response to the host
  logic rsp_valid;
  logic rsp_error;
  reg_data_t rsp_rdata;

  // Write fence of a code-SRAM write
  logic fence_open;
  logic take_host;

  // Local access
  logic global_write;
  logic chcfg_write;
  logic chcfg_refused;
  reg_data_t global_rdata;
  reg_data_t chcfg_rdata;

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
      .host(host_bus),
      .write_hold(fence_open)
  );

  function automatic logic in_window(reg_addr_t addr, reg_addr_t base, reg_addr_t size);
    return (addr >= base) && (addr < base + size);
  endfunction

  // Address decode
  always_comb begin
    dec_unit  = '0;
    dec_local = LOCAL_NONE;
    dec_sram  = in_window(host_bus.req_addr, CODE_RAM_BASE, CODE_RAM_SIZE) ||
        in_window(host_bus.req_addr, SEC_RAM_BASE, SEC_RAM_SIZE);

    if (in_window(host_bus.req_addr, GLOBAL_BASE, UNIT_WINDOW_SIZE)) begin
      if (dec_global_hit) begin
        dec_local = LOCAL_GLOBAL;
      end
    end else if (in_window(host_bus.req_addr, CHCFG_BASE, UNIT_WINDOW_SIZE)) begin
      if (dec_chcfg_hit) begin
        dec_local = LOCAL_CHCFG;
      end
    end else begin
      dec_unit[UNIT_SMP] = in_window(host_bus.req_addr, SMP_BASE, UNIT_WINDOW_SIZE);
      dec_unit[UNIT_CODE] = in_window(host_bus.req_addr, CODE_BASE, UNIT_WINDOW_SIZE) || dec_sram;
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
    if (host_bus.req_write && (dec_local == LOCAL_GLOBAL) && dec_global_read_only) begin
      dec_error = 1'b1;
    end
  end

  // Host request
  assign take_host = (state == REGS_IDLE) && host_bus.req_valid;
  assign host_bus.req_ready = take_host;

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
          if (take_host) begin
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
            rsp_error <= (req_local == LOCAL_CHCFG) && chcfg_refused;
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
    if (take_host) begin
      req_write <= host_bus.req_write;
      req_addr <= host_bus.req_addr;
      req_wdata <= host_bus.req_wdata;
      req_local <= dec_local;
      req_unit <= dec_unit;
      req_sram <= dec_sram;
    end
  end

  always_ff @(posedge clk_core) begin
    case (state)
      REGS_LOCAL_READ: begin
        rsp_rdata <= (req_local == LOCAL_CHCFG) ? chcfg_rdata : global_rdata;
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

  // Write fence
  // The fence opens with the response of a code-SRAM write that the code memory took, and closes
  // once no host access waits for the port. The code memory holds the write from the cycle of its
  // response, so the wait is seen from the first cycle the fence is open. The write response is
  // held in the slave meanwhile. The fence also waits until no read is between the units and the
  // slave, so that a read which found the write waiting is answered before the write.
  assign forward_done = ((state == REGS_FORWARD) && selected_req_ready && selected_rsp_valid) ||
      ((state == REGS_WAIT) && selected_rsp_valid);

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      fence_open <= 1'b0;
    end else if (forward_done && req_write && req_sram && !selected_rsp_error) begin
      fence_open <= 1'b1;
    end else if (!code_host_waiting && (state == REGS_IDLE) && !rsp_valid) begin
      fence_open <= 1'b0;
    end
  end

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

  // Local registers
  assign global_write = (state == REGS_LOCAL) && req_write && (req_local == LOCAL_GLOBAL);
  assign chcfg_write = (state == REGS_LOCAL) && req_write && (req_local == LOCAL_CHCFG);

  lnt_reg_global u_global (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .decode_addr(host_bus.req_addr),
      .decode_hit(dec_global_hit),
      .decode_read_only(dec_global_read_only),
      .addr(req_addr),
      .wdata(req_wdata),
      .write(global_write),
      .rdata(global_rdata),
      .refused(rsp_valid && rsp_error),
      .ctrl(cfg.ctrl),
      .sample_gap(cfg.gap),
      .irq(irq),
      .events(events)
  );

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

endmodule

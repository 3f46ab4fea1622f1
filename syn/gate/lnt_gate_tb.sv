// Short test of lnt_top as a netlist: reset from unknown state, then AXI4-Lite
module lnt_gate_tb;
  timeunit 1ps; timeprecision 1ps;

  import lnt_pkg::*;

  localparam int unsigned CORE_HALF_PS = 1250;
  localparam int unsigned SMP_HALF_PS = 12500;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 400;
  localparam int unsigned WATCHDOG_CYCLES = 4000;
  localparam int unsigned RESP_OKAY = 0;

  // Global registers, from include/lnt_regs.h
  localparam logic [REG_ADDR_W-1:0] ID_ADDR = 20'h00000;
  localparam logic [REG_ADDR_W-1:0] VERSION_ADDR = 20'h00004;
  localparam logic [REG_ADDR_W-1:0] SCRATCH_ADDR = 20'h00018;
  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h4C4E5447;
  localparam logic [REG_DATA_W-1:0] VERSION_VALUE = 32'h00010000;
  localparam logic [REG_DATA_W-1:0] SCRATCH_VALUE = 32'hA5C3_5A3C;

  logic                  clk_smp;
  logic                  rst_smp_n;
  logic [  SAMPLE_W-1:0] smp_i;
  logic [  SAMPLE_W-1:0] smp_q;
  logic                  meas_epoch;
  logic                  time_mark;
  logic                  clk_core;
  logic                  rst_core_n;
  logic                  s_axil_awvalid;
  logic                  s_axil_awready;
  logic [REG_ADDR_W-1:0] s_axil_awaddr;
  logic [           2:0] s_axil_awprot;
  logic                  s_axil_wvalid;
  logic                  s_axil_wready;
  logic [REG_DATA_W-1:0] s_axil_wdata;
  logic [REG_STRB_W-1:0] s_axil_wstrb;
  logic                  s_axil_bvalid;
  logic                  s_axil_bready;
  logic [           1:0] s_axil_bresp;
  logic                  s_axil_arvalid;
  logic                  s_axil_arready;
  logic [REG_ADDR_W-1:0] s_axil_araddr;
  logic [           2:0] s_axil_arprot;
  logic                  s_axil_rvalid;
  logic                  s_axil_rready;
  logic [REG_DATA_W-1:0] s_axil_rdata;
  logic [           1:0] s_axil_rresp;
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [           3:0] m_axi_awid;
  logic [          39:0] m_axi_awaddr;
  logic [           7:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic [           3:0] m_axi_awcache;
  logic [           2:0] m_axi_awprot;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [          63:0] m_axi_wdata;
  logic [           7:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [           3:0] m_axi_bid;
  logic [           1:0] m_axi_bresp;
  logic                  irq;

  lnt_top dut (
      .clk_smp(clk_smp),
      .rst_smp_n(rst_smp_n),
      .smp_i(smp_i),
      .smp_q(smp_q),
      .meas_epoch(meas_epoch),
      .time_mark(time_mark),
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
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .irq(irq)
  );

  // Clocks
  initial begin
    clk_core = 1'b0;
    forever #(CORE_HALF_PS) clk_core = ~clk_core;
  end

  initial begin
    clk_smp = 1'b0;
    #(CORE_HALF_PS / 2);
    forever #(SMP_HALF_PS) clk_smp = ~clk_smp;
  end

  // Quiet sample and memory sides
  assign smp_i = '0;
  assign smp_q = '0;
  assign meas_epoch = 1'b0;
  assign m_axi_awready = 1'b1;
  assign m_axi_wready = 1'b1;
  assign m_axi_bvalid = 1'b0;
  assign m_axi_bid = '0;
  assign m_axi_bresp = '0;
  assign s_axil_awprot = '0;
  assign s_axil_arprot = '0;

  // Control outputs out of reset
  // From the first edge after each reset is released, every control output
  // must be 0 or 1, and no burst or interrupt may start without a channel.
  int unsigned core_cycles;
  int unsigned errors;
  bit core_out_of_reset;
  bit smp_out_of_reset;

  initial begin
    core_cycles = 0;
    errors = 0;
    core_out_of_reset = 1'b0;
    smp_out_of_reset = 1'b0;
  end

  always @(posedge clk_core) begin
    core_cycles <= core_cycles + 1;
    if (core_cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "lnt_gate_tb: watchdog after %0d core cycles", core_cycles);
    end
    if (core_out_of_reset) begin
      if ($isunknown(
              {
                s_axil_awready,
                s_axil_wready,
                s_axil_bvalid,
                s_axil_arready,
                s_axil_rvalid,
                irq,
                m_axi_awvalid,
                m_axi_wvalid,
                m_axi_bready
              }
          )) begin
        errors <= errors + 1;
        $error("lnt_gate_tb: a core control output is unknown at core cycle %0d", core_cycles);
      end
      if (m_axi_awvalid === 1'b1 || m_axi_wvalid === 1'b1 || irq === 1'b1) begin
        errors <= errors + 1;
        $error("lnt_gate_tb: a burst or interrupt with no channel started");
      end
    end
    if (rst_core_n === 1'b1) begin
      core_out_of_reset <= 1'b1;
    end
  end

  always @(posedge clk_smp) begin
    if (smp_out_of_reset && $isunknown(time_mark)) begin
      errors <= errors + 1;
      $error("lnt_gate_tb: time_mark is unknown out of reset");
    end
    if (rst_smp_n === 1'b1) begin
      smp_out_of_reset <= 1'b1;
    end
  end

  // AXI4-Lite master
  task automatic axil_write(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] data);
    bit address_taken;
    bit data_taken;
    s_axil_awaddr <= addr;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata <= data;
    s_axil_wstrb <= '1;
    s_axil_wvalid <= 1'b1;
    address_taken = 1'b0;
    data_taken = 1'b0;
    while (!(address_taken && data_taken)) begin
      @(posedge clk_core);
      if (s_axil_awvalid && s_axil_awready === 1'b1) begin
        address_taken = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready === 1'b1) begin
        data_taken = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
    end
    s_axil_bready <= 1'b1;
    do @(posedge clk_core); while (s_axil_bvalid !== 1'b1);
    s_axil_bready <= 1'b0;
    if (s_axil_bresp !== RESP_OKAY) begin
      errors++;
      $error("lnt_gate_tb: write of %h answered %b", addr, s_axil_bresp);
    end
  endtask

  task automatic axil_read(input logic [REG_ADDR_W-1:0] addr, output logic [REG_DATA_W-1:0] data);
    s_axil_araddr <= addr;
    s_axil_arvalid <= 1'b1;
    do @(posedge clk_core); while (s_axil_arready !== 1'b1);
    s_axil_arvalid <= 1'b0;
    s_axil_rready <= 1'b1;
    while (s_axil_rvalid !== 1'b1) @(posedge clk_core);
    data = s_axil_rdata;
    @(posedge clk_core);
    s_axil_rready <= 1'b0;
    if (s_axil_rresp !== RESP_OKAY) begin
      errors++;
      $error("lnt_gate_tb: read of %h answered %b", addr, s_axil_rresp);
    end
  endtask

  task automatic expect_read(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] value);
    logic [REG_DATA_W-1:0] data;
    axil_read(addr, data);
    if (data !== value) begin
      errors++;
      $error("lnt_gate_tb: %h reads %h, expected %h", addr, data, value);
    end
  endtask

  // Test
  initial begin
    rst_core_n = 1'b0;
    rst_smp_n = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_rready = 1'b0;

    repeat (RESET_CYCLES) @(posedge clk_smp);
    rst_smp_n <= 1'b1;
    repeat (RESET_CYCLES) @(posedge clk_core);
    rst_core_n <= 1'b1;
    repeat (RESET_CYCLES) @(posedge clk_core);

    expect_read(ID_ADDR, ID_VALUE);
    expect_read(VERSION_ADDR, VERSION_VALUE);
    axil_write(SCRATCH_ADDR, SCRATCH_VALUE);
    expect_read(SCRATCH_ADDR, SCRATCH_VALUE);
    axil_write(SCRATCH_ADDR, ~SCRATCH_VALUE);
    expect_read(SCRATCH_ADDR, ~SCRATCH_VALUE);

    while (core_cycles < CHECK_CYCLES) @(posedge clk_core);
    if (errors == 0 && core_out_of_reset && smp_out_of_reset) begin
      $display("PASS: test gate_axil, %0d core cycles", core_cycles);
    end else begin
      $error("lnt_gate_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule

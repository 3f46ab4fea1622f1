// Top-level testbench: clocks, pin driver and monitors around lnt_top
`ifndef LNT_TB_SMP_STREAM
`define LNT_TB_SMP_STREAM dut.smp_stream
`endif

module lnt_tb;
  timeunit 1ps; timeprecision 1ps;

  import lnt_pkg::*;

  typedef byte unsigned ubyte_t;
  typedef longint unsigned ulongint_t;
  typedef int unsigned uint_t;

  localparam int unsigned CORE_HALF_PS = 1250;

  // Host side of the testbench, written in C++
  import "DPI-C" function int lnt_tb_start(
    input string test_name,
    input longint unsigned seed,
    input bit verbose
  );
  import "DPI-C" function int unsigned lnt_tb_smp_period();
  import "DPI-C" function int unsigned lnt_tb_smp_phase();
  import "DPI-C" function void lnt_tb_smp_edge(
    input longint unsigned now,
    input bit time_mark_seen,
    output byte unsigned next_i,
    output byte unsigned next_q,
    output bit next_rst_n,
    output bit epoch_value,
    output int unsigned epoch_delay
  );
  import "DPI-C" function int lnt_tb_core_edge(
    input longint unsigned now,
    input bit awready,
    input bit wready,
    input bit bvalid,
    input byte unsigned bresp,
    input bit arready,
    input bit rvalid,
    input int unsigned rdata,
    input byte unsigned rresp,
    input bit irq_seen,
    input bit stream_valid,
    input bit stream_ready,
    input byte unsigned stream_i,
    input byte unsigned stream_q,
    input longint unsigned stream_index,
    input bit stream_epoch,
    input bit stream_blank,
    input bit stream_gap,
    input bit dma_awvalid,
    input bit dma_wvalid,
    output bit next_rst_n,
    output bit next_awvalid,
    output int unsigned next_awaddr,
    output bit next_wvalid,
    output int unsigned next_wdata,
    output byte unsigned next_wstrb,
    output bit next_bready,
    output bit next_arvalid,
    output int unsigned next_araddr,
    output bit next_rready
  );
  import "DPI-C" function void lnt_tb_axi_edge(
    input bit rst_n,
    input bit awvalid,
    input int unsigned awid,
    input longint unsigned awaddr,
    input int unsigned awlen,
    input int unsigned awsize,
    input int unsigned awburst,
    input int unsigned awcache,
    input int unsigned awprot,
    input bit wvalid,
    input longint unsigned wdata,
    input int unsigned wstrb,
    input bit wlast,
    input bit bready,
    output bit awready,
    output bit wready,
    output bit bvalid,
    output int unsigned bid,
    output int unsigned bresp
  );
  import "DPI-C" function int unsigned lnt_tb_errors();
  import "DPI-C" function bit lnt_tb_hold_integrations();
  import "DPI-C" function bit lnt_tb_hold_symbols();
  import "DPI-C" function void lnt_tb_report(input string message);
  import "DPI-C" function int unsigned lnt_tb_finish();

  // Clocks and resets
  logic clk_core;
  logic clk_smp;
  logic rst_core_n;
  logic rst_smp_n;

  // Sample input
  logic [SAMPLE_W-1:0] smp_i;
  logic [SAMPLE_W-1:0] smp_q;
  logic meas_epoch;
  logic time_mark;

  // Register bus
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [REG_ADDR_W-1:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [REG_DATA_W-1:0] s_axil_wdata;
  logic [REG_STRB_W-1:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [REG_ADDR_W-1:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [REG_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  // DMA master, answered by the memory model on the host side
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [63:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;

  logic irq;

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

  // Sample stream as it leaves the sample path
  logic stream_valid;
  logic stream_ready;
  sample_t stream_sample;

  assign stream_valid = `LNT_TB_SMP_STREAM.valid;
  assign stream_ready = `LNT_TB_SMP_STREAM.ready;
  assign stream_sample = `LNT_TB_SMP_STREAM.sample;

  assign s_axil_awprot = 3'b000;
  assign s_axil_arprot = 3'b000;

  // Test selection
  string test_name;
  longint unsigned seed;
  int watchdog_limit;
  bit started;

  initial begin
    started = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) begin
      $fatal(1, "lnt_tb: no +test=NAME given");
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    watchdog_limit = lnt_tb_start(test_name, seed, $test$plusargs("verbose"));
    if (watchdog_limit <= 0) begin
      $fatal(1, "lnt_tb: unknown test %s", test_name);
    end
    started = 1'b1;
  end

  // Core clock at 400 MHz
  initial begin
    clk_core = 1'b0;
    forever #(CORE_HALF_PS) clk_core = ~clk_core;
  end

  // Sample clock at a tenth of the core clock on average. Its edges wander
  // against the core clock, with periods drawn by the host. Every delay the
  // host gives is at least 200 ps, never zero.
  int unsigned smp_period;
  /* verilator lint_off ZERODLY */
  initial begin
    clk_smp = 1'b0;
    wait (started);
    #(lnt_tb_smp_phase());
    forever begin
      clk_smp = 1'b1;
      smp_period = lnt_tb_smp_period();
      #(smp_period / 2);
      clk_smp = 1'b0;
      #(smp_period - smp_period / 2);
    end
  end
  /* verilator lint_on ZERODLY */

  // Both domains start in reset, and the host releases them
  initial begin
    rst_core_n = 1'b0;
    rst_smp_n = 1'b0;
    smp_i = '0;
    smp_q = '0;
    meas_epoch = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_rready = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
  end

  // Errors found by the host end the test with a failure
  int unsigned errors_seen = 0;

  function automatic void check_host_errors();
    int unsigned errors_now;
    errors_now = lnt_tb_errors();
    if (errors_now != errors_seen) begin
      errors_seen = errors_now;
      $error("lnt_tb: %0d mismatch(es) so far, see the messages above", errors_now);
    end
  endfunction

  // Sample domain driver
  byte unsigned next_i;
  byte unsigned next_q;
  bit next_smp_rst_n;
  bit epoch_value;
  int unsigned epoch_delay;

  always @(posedge clk_smp) begin
    if (started) begin
      if (rst_smp_n && $isunknown(time_mark)) begin
        lnt_tb_report("time_mark is unknown out of reset");
      end
      lnt_tb_smp_edge($time, time_mark === 1'b1, next_i, next_q, next_smp_rst_n, epoch_value,
                      epoch_delay);
      smp_i <= next_i;
      smp_q <= next_q;
      rst_smp_n <= next_smp_rst_n;
      if (epoch_delay != 0) begin
        /* verilator lint_off ZERODLY */
        meas_epoch <= #(epoch_delay) epoch_value;
        /* verilator lint_on ZERODLY */
      end
      check_host_errors();
    end
  end

  // Core domain driver and monitors. The host hands back whole words; only
  // the low bits reach the ports.
  bit next_core_rst_n;
  bit next_awvalid;
  /* verilator lint_off UNUSEDSIGNAL */
  int unsigned next_awaddr;
  byte unsigned next_wstrb;
  int unsigned next_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  bit next_wvalid;
  int unsigned next_wdata;
  bit next_bready;
  bit next_arvalid;
  bit next_rready;
  bit next_m_awready;
  bit next_m_wready;
  bit next_m_bvalid;
  /* verilator lint_off UNUSEDSIGNAL */
  int unsigned next_m_bid;
  int unsigned next_m_bresp;
  /* verilator lint_on UNUSEDSIGNAL */
  int core_cycles;

  initial core_cycles = 0;

  always @(posedge clk_core) begin : core_edge
    int finished;
    if (started) begin
      core_cycles <= core_cycles + 1;
      if (core_cycles > watchdog_limit) begin
        $fatal(1, "lnt_tb: watchdog, test %s still running after %0d core cycles", test_name,
               core_cycles);
      end

      if (rst_core_n && $isunknown(
              {
                s_axil_awready,
                s_axil_wready,
                s_axil_bvalid,
                s_axil_arready,
                s_axil_rvalid,
                irq,
                stream_valid,
                m_axi_awvalid,
                m_axi_wvalid,
                m_axi_bready
              }
          )) begin
        lnt_tb_report("a control output of lnt_top is unknown out of reset");
      end
      if (stream_valid === 1'b1 && $isunknown(stream_sample)) begin
        lnt_tb_report("the sample stream carries unknown bits");
      end

      lnt_tb_axi_edge(rst_core_n === 1'b1, m_axi_awvalid === 1'b1, uint_t'(m_axi_awid),
                      ulongint_t'(m_axi_awaddr), uint_t'(m_axi_awlen), uint_t'(m_axi_awsize),
                      uint_t'(m_axi_awburst), uint_t'(m_axi_awcache), uint_t'(m_axi_awprot),
                      m_axi_wvalid === 1'b1, ulongint_t'(m_axi_wdata), uint_t'(m_axi_wstrb),
                      m_axi_wlast === 1'b1, m_axi_bready === 1'b1, next_m_awready,
                      next_m_wready, next_m_bvalid, next_m_bid, next_m_bresp);
      m_axi_awready <= next_m_awready;
      m_axi_wready <= next_m_wready;
      m_axi_bvalid <= next_m_bvalid;
      m_axi_bid <= next_m_bid[3:0];
      m_axi_bresp <= next_m_bresp[1:0];

      finished = lnt_tb_core_edge(
        $time,
        s_axil_awready === 1'b1,
        s_axil_wready === 1'b1,
        s_axil_bvalid === 1'b1,
        ubyte_t'(s_axil_bresp),
        s_axil_arready === 1'b1,
        s_axil_rvalid === 1'b1,
        s_axil_rdata,
        ubyte_t'(s_axil_rresp),
        irq === 1'b1,
        stream_valid === 1'b1,
        stream_ready === 1'b1,
        ubyte_t'(stream_sample.i),
        ubyte_t'(stream_sample.q),
        ulongint_t'(stream_sample.index),
        stream_sample.epoch === 1'b1,
        stream_sample.blank === 1'b1,
        stream_sample.gap === 1'b1,
        m_axi_awvalid === 1'b1,
        m_axi_wvalid === 1'b1,
        next_core_rst_n,
        next_awvalid,
        next_awaddr,
        next_wvalid,
        next_wdata,
        next_wstrb,
        next_bready,
        next_arvalid,
        next_araddr,
        next_rready
      );
      rst_core_n <= next_core_rst_n;
      s_axil_awvalid <= next_awvalid;
      s_axil_awaddr <= next_awaddr[REG_ADDR_W-1:0];
      s_axil_wvalid <= next_wvalid;
      s_axil_wdata <= next_wdata;
      s_axil_wstrb <= next_wstrb[REG_STRB_W-1:0];
      s_axil_bready <= next_bready;
      s_axil_arvalid <= next_arvalid;
      s_axil_araddr <= next_araddr[REG_ADDR_W-1:0];
      s_axil_rready <= next_rready;
      check_host_errors();

      if (finished != 0) begin
        if (lnt_tb_finish() != 0 && errors_seen == 0) begin
          $error("lnt_tb: test %s failed", test_name);
        end
        $finish;
      end
    end
  end

  // Loss-path hooks. While the host asks for it, both valid and ready of
  // lnt_dump's integration or symbol output are forced low, so neither side
  // sees a handshake and lnt_dump backs up as behind a stalled consumer. A
  // hold starts only between offers, because lnt_disc reads an offered record
  // over several cycles. lnt_dump's checker expects its queue head to be
  // offered to lnt_disc, so that one property is off during that hold.
  bit integrations_held;
  bit symbols_held;

  initial begin
    integrations_held = 1'b0;
    symbols_held = 1'b0;
  end

  always @(negedge clk_core) begin
    if (started && rst_core_n === 1'b1) begin
      if (!integrations_held && lnt_tb_hold_integrations() && dut.integrations.valid !== 1'b1) begin
        $assertoff(0, dut.u_dump.u_dump_chk.a_fork_offered);
        force dut.integrations.valid = 1'b0;
        force dut.integrations.ready = 1'b0;
        integrations_held <= 1'b1;
      end else if (integrations_held && !lnt_tb_hold_integrations()) begin
        release dut.integrations.valid;
        release dut.integrations.ready;
        $asserton(0, dut.u_dump.u_dump_chk.a_fork_offered);
        integrations_held <= 1'b0;
      end
      if (!symbols_held && lnt_tb_hold_symbols() && dut.symbols.valid !== 1'b1) begin
        force dut.symbols.valid = 1'b0;
        force dut.symbols.ready = 1'b0;
        symbols_held <= 1'b1;
      end else if (symbols_held && !lnt_tb_hold_symbols()) begin
        release dut.symbols.valid;
        release dut.symbols.ready;
        symbols_held <= 1'b0;
      end
    end
  end

endmodule

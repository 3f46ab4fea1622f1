// Lenticular-GNSS B1 tracking baseband, top level
module lnt_top
  import lnt_pkg::*;
#(
    localparam int unsigned AXI_PROT_W = 3,
    localparam int unsigned AXI_RESP_W = 2,
    localparam int unsigned AXI_ID_W = 4,
    localparam int unsigned AXI_ADDR_W = 40,
    localparam int unsigned AXI_LEN_W = 8,
    localparam int unsigned AXI_SIZE_W = 3,
    localparam int unsigned AXI_BURST_W = 2,
    localparam int unsigned AXI_CACHE_W = 4,
    localparam int unsigned AXI_DATA_W = 64,
    localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8
) (
    // Sample domain
    input  logic                clk_smp,
    input  logic                rst_smp_n,
    input  logic [SAMPLE_W-1:0] smp_i,
    input  logic [SAMPLE_W-1:0] smp_q,
    input  logic                meas_epoch,
    output logic                time_mark,

    // Core domain
    input logic clk_core,
    input logic rst_core_n,

    // AXI4-Lite slave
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

    // AXI4 master, write channels
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [   AXI_ID_W-1:0] m_axi_awid,
    output logic [ AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] m_axi_awlen,
    output logic [ AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [AXI_BURST_W-1:0] m_axi_awburst,
    output logic [AXI_CACHE_W-1:0] m_axi_awcache,
    output logic [ AXI_PROT_W-1:0] m_axi_awprot,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    output logic [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic [ AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    input  logic [   AXI_ID_W-1:0] m_axi_bid,
    input  logic [ AXI_RESP_W-1:0] m_axi_bresp,

    output logic irq
);

  lnt_smp_if smp_stream ();
  lnt_cfg_if cfg ();
  lnt_event_if events ();

  lnt_reg_if smp_bus ();
  lnt_reg_if code_bus ();
  lnt_reg_if dump_bus ();
  lnt_reg_if disc_bus ();
  lnt_reg_if loop_bus ();
  lnt_reg_if seq_bus ();
  lnt_reg_if meas_bus ();
  lnt_reg_if acq_bus ();
  lnt_reg_if dma_bus ();
  lnt_reg_if nco_bus ();
  logic code_host_waiting;

  lnt_smp_in u_smp_in (
      .clk_smp(clk_smp),
      .rst_smp_n(rst_smp_n),
      .smp_i(smp_i),
      .smp_q(smp_q),
      .meas_epoch(meas_epoch),
      .time_mark(time_mark),
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .smp(smp_stream),
      .reg_bus(smp_bus),
      .events(events)
  );

  lnt_regs u_regs (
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
      .irq(irq),
      .smp_bus(smp_bus),
      .code_bus(code_bus),
      .code_host_waiting(code_host_waiting),
      .dump_bus(dump_bus),
      .disc_bus(disc_bus),
      .loop_bus(loop_bus),
      .seq_bus(seq_bus),
      .meas_bus(meas_bus),
      .acq_bus(acq_bus),
      .dma_bus(dma_bus),
      .nco_bus(nco_bus),
      .cfg(cfg),
      .events(events)
  );

  // Correlator path
  lnt_slot_if nco_slots ();
  lnt_slot_if code_slots ();
  lnt_psum_if psums ();
  lnt_words_if words ();
  lnt_intg_if integrations ();
  lnt_sym_if symbols ();
  lnt_shadow_if loop_shadow ();
  lnt_phase_if phase ();
  lnt_seqctl_if seqctl ();
  lnt_start_if start ();
  lnt_latch_if epoch_latch ();
  lnt_chip_req_if acq_chips ();
  lnt_chip_req_if sec_chips ();
  lnt_chanctl_if chanctl ();
  lnt_intg_if dump_records ();
  lnt_phase_wr_if phase_wr ();
  lnt_search_if search ();
  lnt_handoff_if handoff ();

  lnt_nco u_nco (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .smp(smp_stream),
      .cfg(cfg),
      .reg_bus(nco_bus),
      .slot(nco_slots),
      .loop_shadow(loop_shadow),
      .phase(phase),
      .seqctl(seqctl),
      .start(start),
      .chanctl(chanctl),
      .handoff(handoff),
      .latch(epoch_latch),
      .words(words),
      .events(events)
  );

  lnt_code_mem u_code_mem (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .slot_in(nco_slots),
      .slot_out(code_slots),
      .cfg(cfg),
      .reg_bus(code_bus),
      .host_waiting(code_host_waiting),
      .start(start),
      .acq_port(acq_chips),
      .sec_port(sec_chips),
      .events(events)
  );

  lnt_corr u_corr (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .slot(code_slots),
      .psum(psums),
      .events(events)
  );

  lnt_dump u_dump (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .psum(psums),
      .intg(integrations),
      .dump_rec(dump_records),
      .sym(symbols),
      .cfg(cfg),
      .reg_bus(dump_bus),
      .phase(phase),
      .phase_wr(phase_wr),
      .start(start),
      .sec_port(sec_chips),
      .seqctl(seqctl),
      .words(words),
      .events(events)
  );

  // Loop path
  lnt_disc_if discriminators ();
  lnt_loop_req_if loop_requests ();
  lnt_chstat_if chstat ();
  lnt_meas_rec_if meas_records ();

  lnt_disc u_disc (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .intg(integrations),
      .disc(discriminators),
      .seqctl(seqctl),
      .reg_bus(disc_bus)
  );

  lnt_chan_seq u_chan_seq (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .disc(discriminators),
      .loop_req(loop_requests),
      .seqctl(seqctl),
      .chanctl(chanctl),
      .chstat(chstat),
      .phase_wr(phase_wr),
      .phase(phase),
      .search(search),
      .handoff(handoff),
      .loop_params(loop_shadow),
      .start(start),
      .cfg(cfg),
      .reg_bus(seq_bus),
      .events(events)
  );

  lnt_loop u_loop (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .req(loop_requests),
      .shadow(loop_shadow),
      .start(start),
      .chanctl(chanctl),
      .cfg(cfg),
      .reg_bus(loop_bus),
      .events(events)
  );

  // Measurements and records
  lnt_meas u_meas (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .latch(epoch_latch),
      .chstat(chstat),
      .cfg(cfg),
      .rec(meas_records),
      .reg_bus(meas_bus),
      .events(events)
  );

  lnt_dma u_dma (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .meas_rec(meas_records),
      .sym(symbols),
      .dump_rec(dump_records),
      .cfg(cfg),
      .reg_bus(dma_bus),
      .events(events),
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
      .m_axi_bresp(m_axi_bresp)
  );

  // Acquisition
  lnt_acq u_acq (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .smp(smp_stream),
      .cfg(cfg),
      .reg_bus(acq_bus),
      .chips(acq_chips),
      .search(search),
      .loop_params(loop_shadow),
      .events(events)
  );

endmodule

// Record output unit. Measurement, symbol and dump records are formatted into
// 64-bit words and queued whole in a 1,024-word record FIFO. At the FIFO head
// each record is checked against the free space of its ring, then written to
// system memory in INCR bursts of up to 16 beats, and the ring's WPTR moves
// past it once all of its bursts have had an OKAY response.
module lnt_dma
  import lnt_pkg::*;
  import lnt_dma_pkg::*;
#(
    localparam int unsigned AXI_PROT_W  = 3,
    localparam int unsigned AXI_RESP_W  = 2,
    localparam int unsigned AXI_ID_W    = 4,
    localparam int unsigned AXI_ADDR_W  = 40,
    localparam int unsigned AXI_LEN_W   = 8,
    localparam int unsigned AXI_SIZE_W  = 3,
    localparam int unsigned AXI_BURST_W = 2,
    localparam int unsigned AXI_CACHE_W = 4,
    localparam int unsigned AXI_DATA_W  = 64,
    localparam int unsigned AXI_STRB_W  = AXI_DATA_W / 8
) (
    input logic clk_core,
    input logic rst_core_n,

    lnt_meas_rec_if.sink meas_rec,
    lnt_sym_if.sink      sym,
    lnt_intg_if.sink     dump_rec,
    lnt_cfg_if.sink      cfg,
    lnt_reg_if.slave     reg_bus,
    lnt_event_if.dma     events,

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
    input  logic [ AXI_RESP_W-1:0] m_axi_bresp
);

  if ((AXI_ADDR_W != ADDR_W) || (AXI_DATA_W != WORD_W) || (AXI_CACHE_W != CACHE_W) ||
      (AXI_PROT_W != PROT_W) || (AXI_SIZE_W != 3) || (AXI_BURST_W != 2)) begin : g_width_check
    $error("lnt_dma port widths do not match lnt_dma_pkg");
  end

  // Register settings and ring state
  logic [NUM_RINGS-1:0] ring_en;
  addr_t [NUM_RINGS-1:0] ring_base;
  ring_ptr_t [NUM_RINGS-1:0] ring_size;
  ring_ptr_t [NUM_RINGS-1:0] ring_rptr;
  ring_ptr_t [NUM_RINGS-1:0] ring_thresh;
  logic [CACHE_W-1:0] axi_cache;
  logic [PROT_W-1:0] axi_prot;
  beats_t burst_limit;
  logic [NUM_RINGS-1:0] enable_rise;
  logic [NUM_RINGS-1:0] err_clear;
  logic [NUM_RINGS-1:0] full_clear;
  logic peak_clear;
  fifo_level_t fifo_peak;
  ring_ptr_t [NUM_RINGS-1:0] ring_wptr;
  logic [NUM_RINGS-1:0] ring_err;
  logic [NUM_RINGS-1:0] ring_full;
  logic [NUM_RINGS-1:0] ring_busy;
  logic [NUM_RINGS-1:0] ring_resp_error;
  logic [NUM_RINGS-1:0] ring_threshold;

  // Formatter to record FIFO
  fifo_level_t free_words;
  logic reserve;
  rec_len_t reserve_words;
  logic word_valid;
  word_t word_data;
  logic word_last;
  rec_type_e word_type;
  logic recfifo_overflow;

  // Record FIFO to planner and data reader
  logic type_valid;
  rec_type_e type_head;
  logic type_pop;
  logic read_issue;
  logic skip;
  beats_t skip_words;
  word_t read_data;

  // Planner
  ring_ptr_t [NUM_RINGS-1:0] alloc_ptr;
  logic [NUM_RINGS-1:0] track_full;
  logic [NUM_RINGS-1:0] sample;
  logic [NUM_RINGS-1:0] drop;
  logic [NUM_RINGS-1:0] burst_push;
  logic burst_end;
  ring_ptr_t burst_end_ptr;
  logic aw_full;
  logic aw_push;
  aw_cmd_t aw_cmd;
  logic w_full;
  logic w_push;
  w_cmd_t w_cmd;

  logic [NUM_RINGS-1:0] resp_valid;
  logic resp_okay;

  logic [NUM_RINGS-1:0] drop_q;

  // Registers
  lnt_dma_regs u_regs (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .reg_bus    (reg_bus),
      .ring_en    (ring_en),
      .ring_base  (ring_base),
      .ring_size  (ring_size),
      .ring_rptr  (ring_rptr),
      .ring_thresh(ring_thresh),
      .axi_cache  (axi_cache),
      .axi_prot   (axi_prot),
      .burst_limit(burst_limit),
      .enable_rise(enable_rise),
      .err_clear  (err_clear),
      .full_clear (full_clear),
      .peak_clear (peak_clear),
      .ring_wptr  (ring_wptr),
      .ring_err   (ring_err),
      .ring_full  (ring_full),
      .ring_busy  (ring_busy),
      .fifo_peak  (fifo_peak)
  );

  // Formatter
  lnt_dma_format u_format (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .meas_rec     (meas_rec),
      .sym          (sym),
      .dump_rec     (dump_rec),
      .dma_en       (cfg.ctrl.dma_en),
      .ring_en      (ring_en),
      .free_words   (free_words),
      .reserve      (reserve),
      .reserve_words(reserve_words),
      .word_valid   (word_valid),
      .word_data    (word_data),
      .word_last    (word_last),
      .word_type    (word_type),
      .overflow     (recfifo_overflow)
  );

  // Record FIFO
  lnt_dma_recfifo u_recfifo (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .reserve      (reserve),
      .reserve_words(reserve_words),
      .free_words   (free_words),
      .peak_clear   (peak_clear),
      .peak_words   (fifo_peak),
      .word_valid   (word_valid),
      .word_data    (word_data),
      .word_last    (word_last),
      .word_type    (word_type),
      .type_valid   (type_valid),
      .type_head    (type_head),
      .type_pop     (type_pop),
      .read_issue   (read_issue),
      .skip         (skip),
      .skip_words   (skip_words),
      .read_data    (read_data)
  );

  // Burst planner
  lnt_dma_plan u_plan (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .type_valid   (type_valid),
      .type_head    (type_head),
      .type_pop     (type_pop),
      .ring_base    (ring_base),
      .ring_size    (ring_size),
      .ring_rptr    (ring_rptr),
      .alloc_ptr    (alloc_ptr),
      .ring_stopped (ring_err),
      .track_full   (track_full),
      .burst_limit  (burst_limit),
      .axi_cache    (axi_cache),
      .axi_prot     (axi_prot),
      .sample       (sample),
      .drop         (drop),
      .burst_push   (burst_push),
      .burst_end    (burst_end),
      .burst_end_ptr(burst_end_ptr),
      .aw_full      (aw_full),
      .aw_push      (aw_push),
      .aw_cmd       (aw_cmd),
      .w_full       (w_full),
      .w_push       (w_push),
      .w_cmd        (w_cmd)
  );

  // Rings
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    lnt_dma_ring u_ring (
        .clk          (clk_core),
        .rst_n        (rst_core_n),
        .size         (ring_size[r]),
        .rptr         (ring_rptr[r]),
        .thresh       (ring_thresh[r]),
        .enable_rise  (enable_rise[r]),
        .err_clear    (err_clear[r]),
        .full_clear   (full_clear[r]),
        .sample       (sample[r]),
        .drop         (drop[r]),
        .burst_push   (burst_push[r]),
        .burst_end    (burst_end),
        .burst_end_ptr(burst_end_ptr),
        .alloc_ptr    (alloc_ptr[r]),
        .track_full   (track_full[r]),
        .resp_valid   (resp_valid[r]),
        .resp_okay    (resp_okay),
        .wptr         (ring_wptr[r]),
        .err          (ring_err[r]),
        .full         (ring_full[r]),
        .busy         (ring_busy[r]),
        .resp_error   (ring_resp_error[r]),
        .threshold    (ring_threshold[r])
    );
  end

  // AXI4 master
  lnt_dma_axi #(
      .AXI_ID_W  (AXI_ID_W),
      .AXI_RESP_W(AXI_RESP_W),
      .AXI_LEN_W (AXI_LEN_W),
      .AXI_STRB_W(AXI_STRB_W)
  ) u_axi (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .aw_push      (aw_push),
      .aw_cmd       (aw_cmd),
      .aw_full      (aw_full),
      .w_push       (w_push),
      .w_cmd        (w_cmd),
      .w_full       (w_full),
      .read_issue   (read_issue),
      .skip         (skip),
      .skip_words   (skip_words),
      .read_data    (read_data),
      .resp_valid   (resp_valid),
      .resp_okay    (resp_okay),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

  // Events
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      drop_q <= '0;
    end else begin
      drop_q <= drop;
    end
  end

  assign events.recfifo_overflow = EVENT_INC_W'(recfifo_overflow);
  assign events.meas_ring_full = EVENT_INC_W'(drop_q[0]);
  assign events.sym_ring_full = EVENT_INC_W'(drop_q[1]);
  assign events.dma_resp_err = EVENT_INC_W'(|ring_resp_error);
  assign events.meas_ring_thr = ring_threshold[0];
  assign events.sym_ring_thr = ring_threshold[1];

endmodule

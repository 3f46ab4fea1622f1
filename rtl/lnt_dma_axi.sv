// AXI4 write channels of the DMA master. Planned bursts wait in an address
// queue and a write-data command queue that drain independently, so write data
// can lead its address while awready is low. The data reader takes words from
// the record FIFO into a four-beat buffer on credit, which keeps one beat per
// cycle going through the RAM's read latency without looking at wready.
module lnt_dma_axi
  import lnt_dma_pkg::*;
#(
    parameter int unsigned AXI_ID_W   = 4,
    parameter int unsigned AXI_RESP_W = 2,
    parameter int unsigned AXI_LEN_W  = 8,
    parameter int unsigned AXI_STRB_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Commands from the planner
    input  logic    aw_push,
    input  aw_cmd_t aw_cmd,
    output logic    aw_full,
    input  logic    w_push,
    input  w_cmd_t  w_cmd,
    output logic    w_full,

    // Record FIFO read side
    output logic   read_issue,
    output logic   skip,
    output beats_t skip_words,
    input  word_t  read_data,

    // Responses per ring, one cycle after the handshake
    output logic [NUM_RINGS-1:0] resp_valid,
    output logic                 resp_okay,

    // AXI4 write address
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic  [ AXI_ID_W-1:0] m_axi_awid,
    output addr_t                 m_axi_awaddr,
    output logic  [AXI_LEN_W-1:0] m_axi_awlen,
    output logic  [          2:0] m_axi_awsize,
    output logic  [          1:0] m_axi_awburst,
    output logic  [  CACHE_W-1:0] m_axi_awcache,
    output logic  [   PROT_W-1:0] m_axi_awprot,

    // AXI4 write data
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    output word_t                  m_axi_wdata,
    output logic  [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,

    // AXI4 write response
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [AXI_RESP_W-1:0] m_axi_bresp
);

  localparam int unsigned AW_DEPTH = 4;
  localparam int unsigned W_CMD_DEPTH = 4;
  localparam int unsigned W_BUFFER_DEPTH = 4;
  localparam int unsigned W_LEVEL_W = $clog2(W_BUFFER_DEPTH + 1);

  typedef struct packed {
    logic  last;
    word_t data;
  } beat_t;

  logic aw_valid;
  aw_cmd_t aw_head;
  logic aw_pop;

  logic cmd_valid;
  w_cmd_t cmd_head;
  logic cmd_pop;
  beats_t beat_q;
  logic beat_last;
  logic credit;
  logic inflight_q;
  logic inflight_last_q;

  beat_t buffer_push;
  logic buffer_valid;
  beat_t buffer_head;
  logic buffer_pop;
  logic [W_LEVEL_W-1:0] buffer_level;

  // The queues' levels are not needed, and the credit keeps the buffer from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(AW_DEPTH+1)-1:0] aw_level;
  logic [$clog2(W_CMD_DEPTH+1)-1:0] cmd_level;
  logic buffer_full;
  /* verilator lint_on UNUSEDSIGNAL */

  logic bready_q;
  logic resp_take;
  logic [NUM_RINGS-1:0] resp_valid_q;
  logic resp_okay_q;

  // Address channel
  lnt_dma_queue #(
      .WIDTH($bits(aw_cmd_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (aw_push),
      .push_data (aw_cmd),
      .full      (aw_full),
      .head_valid(aw_valid),
      .head      (aw_head),
      .pop       (aw_pop),
      .level     (aw_level)
  );

  assign aw_pop = aw_valid && m_axi_awready;

  assign m_axi_awvalid = aw_valid;
  assign m_axi_awid = AXI_ID_W'(aw_head.ring);
  assign m_axi_awaddr = aw_head.addr;
  assign m_axi_awlen = AXI_LEN_W'(aw_head.len);
  assign m_axi_awsize = AXI_SIZE_WORD;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = aw_head.cache;
  assign m_axi_awprot = aw_head.prot;

  // Write-data commands
  lnt_dma_queue #(
      .WIDTH($bits(w_cmd_t)),
      .DEPTH(W_CMD_DEPTH)
  ) u_w_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (w_push),
      .push_data (w_cmd),
      .full      (w_full),
      .head_valid(cmd_valid),
      .head      (cmd_head),
      .pop       (cmd_pop),
      .level     (cmd_level)
  );

  // Reader. The credit counts a read in flight, so the buffer always has room
  // for the word that arrives.
  assign credit = (buffer_level + W_LEVEL_W'(inflight_q)) < W_LEVEL_W'(W_BUFFER_DEPTH);
  assign skip = cmd_valid && cmd_head.skip;
  assign skip_words = cmd_head.count;
  assign read_issue = cmd_valid && !cmd_head.skip && credit;
  assign beat_last = beat_q == (cmd_head.count - 1'b1);
  assign cmd_pop = skip || (read_issue && beat_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
      inflight_q <= 1'b0;
      inflight_last_q <= 1'b0;
    end else begin
      if (read_issue) begin
        beat_q <= beat_last ? '0 : beat_q + 1'b1;
      end
      inflight_q <= read_issue;
      inflight_last_q <= read_issue && beat_last;
    end
  end

  // Data channel
  assign buffer_push = beat_t'{last: inflight_last_q, data: read_data};

  lnt_dma_queue #(
      .WIDTH($bits(beat_t)),
      .DEPTH(W_BUFFER_DEPTH)
  ) u_w_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (inflight_q),
      .push_data (buffer_push),
      .full      (buffer_full),
      .head_valid(buffer_valid),
      .head      (buffer_head),
      .pop       (buffer_pop),
      .level     (buffer_level)
  );

  assign buffer_pop   = buffer_valid && m_axi_wready;

  assign m_axi_wvalid = buffer_valid;
  assign m_axi_wdata  = buffer_head.data;
  assign m_axi_wstrb  = '1;
  assign m_axi_wlast  = buffer_head.last;

  // Responses. bready is held high out of reset, so responses to bursts
  // abandoned by a core reset are taken and, with no burst tracked, ignored.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
      resp_valid_q <= '0;
      resp_okay_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        resp_valid_q[r] <= resp_take && (m_axi_bid == AXI_ID_W'(r));
      end
      resp_okay_q <= m_axi_bresp == AXI_RESP_OKAY;
    end
  end

  assign resp_take = m_axi_bvalid && bready_q;
  assign m_axi_bready = bready_q;
  assign resp_valid = resp_valid_q;
  assign resp_okay = resp_okay_q;

endmodule

// Two-port RAM, one write and one registered read port, shaped like the ASAP7
// fakeregfile macros; the ports may run on different clocks
module lnt_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     wr_clk,
    input  logic                     wr_enable,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_clk,
    input  logic                     rd_enable,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  if (DEPTH < 2) begin : g_depth_check
    $error("lnt_ram_1r1w needs a depth of at least two");
  end

  // Arrays over 4,096 bits are tiled from fakeregfile macros in the synthesis
  // view, which synthesis selects with LNT_RAM_MACROS. Every other build takes
  // the flop model below and is compiled without the files of the macro view,
  // so the define also hides the instance from it.
`ifdef LNT_RAM_MACROS
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACROS = DEPTH * WIDTH > FLOP_LIMIT_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
`ifdef LNT_RAM_MACROS
    lnt_ram_1r1w_macro #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macros (
        .wr_clk   (wr_clk),
        .wr_enable(wr_enable),
        .wr_addr  (wr_addr),
        .wr_data  (wr_data),
        .rd_clk   (rd_clk),
        .rd_enable(rd_enable),
        .rd_addr  (rd_addr),
        .rd_data  (rd_data)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] array_q[DEPTH];

    always_ff @(posedge wr_clk) begin
      if (wr_enable) begin
        array_q[wr_addr] <= wr_data;
      end
    end

    // A depth that is not a power of two leaves addresses without a word. The
    // read then compares against each word, so it never indexes past the
    // array, and an address without a word reads unknown.
    logic [WIDTH-1:0] read_word;

    if ((1 << $clog2(DEPTH)) == DEPTH) begin : g_read_direct
      assign read_word = array_q[rd_addr];
    end else begin : g_read_select
      always_comb begin
        read_word = 'x;
        for (int unsigned a = 0; a < DEPTH; a++) begin
          if (rd_addr == $clog2(DEPTH)'(a)) begin
            read_word = array_q[a];
          end
        end
      end
    end

    // Read data goes unknown in a cycle without enable, as the macro's does.
    // A read of the word being written in the same cycle is undefined.
    always_ff @(posedge rd_clk) begin
      if (rd_enable) begin
        rd_data <= read_word;
      end else begin
        rd_data <= 'x;
      end
    end
  end

endmodule

// Single-port RAM with a registered read, shaped like the ASAP7 fakeram7 macros
module lnt_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  if (DEPTH < 2) begin : g_depth_check
    $error("lnt_ram_1p needs a depth of at least two");
  end

  // Arrays over 4,096 bits are tiled from fakeram7 macros in the synthesis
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
    lnt_ram_1p_macro #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macros (
        .clk   (clk),
        .enable(enable),
        .write (write),
        .addr  (addr),
        .wdata (wdata),
        .rdata (rdata)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] array_q[DEPTH];

    // A write returns the old word, and read data goes unknown in a cycle
    // without enable, as the macro does. A caller that relies on held read
    // data then fails in four-state simulation instead of on silicon.
    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          array_q[addr] <= wdata;
        end
        rdata <= array_q[addr];
      end else begin
        rdata <= 'x;
      end
    end
  end

endmodule

// Single-port RAM tiled from fakeram7_2048x39 macros, the synthesis view of
// lnt_ram_1p. The low address bits go to every macro and the high bits pick
// a row of macros, whose chip enable alone is raised. The row of a read is
// registered with it, so the read data of the row comes out through a select
// one cycle later, as from the flop model.
module lnt_ram_1p_macro #(
    parameter int unsigned DEPTH = 8192,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned MACRO_DEPTH = 2048;
  localparam int unsigned MACRO_WIDTH = 39;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
  localparam int unsigned TILE_W = COLUMNS * MACRO_WIDTH;

  // Address split
  logic [MACRO_ADDR_W-1:0] word_addr;
  logic [       ROW_W-1:0] row;

  if (ADDR_W > MACRO_ADDR_W) begin : g_rows
    assign word_addr = addr[MACRO_ADDR_W-1:0];
    assign row       = addr[ADDR_W-1:MACRO_ADDR_W];
  end else begin : g_one_row
    assign word_addr = MACRO_ADDR_W'(addr);
    assign row       = '0;
  end

  logic [TILE_W-1:0] wdata_tile;

  always_comb begin
    wdata_tile = '0;
    wdata_tile[WIDTH-1:0] = wdata;
  end

  // Macro array
  logic [TILE_W-1:0] row_rdata[ROWS];

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_enable;

    localparam logic [ROW_W-1:0] ROW = ROW_W'(r);

    assign row_enable = enable && (row == ROW);

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (row_enable),
          .we_in  (write),
          .addr_in(word_addr),
          .wd_in  (wdata_tile[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // Read row select
  logic [ROW_W-1:0] read_row_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      read_row_q <= row;
    end
  end

  // Columns past WIDTH are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TILE_W-1:0] rdata_tile;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    rdata_tile = '0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      if (read_row_q == ROW_W'(r)) begin
        rdata_tile = row_rdata[r];
      end
    end
  end

  assign rdata = rdata_tile[WIDTH-1:0];

endmodule

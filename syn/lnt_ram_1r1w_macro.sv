// Two-port RAM tiled from fakeregfile_128x64 macros, the synthesis view of
// lnt_ram_1r1w. Each port splits its own address into a macro word and a row
// of macros. The read row is registered on the read clock with the read, and
// picks the row's data one cycle later. A depth that is not a multiple of 128
// leaves part of the last row unused, and an address past the last row
// writes nothing.
module lnt_ram_1r1w_macro #(
    parameter int unsigned DEPTH = 1024,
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

  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
  localparam int unsigned TILE_W = COLUMNS * MACRO_WIDTH;

  // Address split
  logic [MACRO_ADDR_W-1:0] wr_word;
  logic [       ROW_W-1:0] wr_row;
  logic [MACRO_ADDR_W-1:0] rd_word;
  logic [       ROW_W-1:0] rd_row;

  if (ADDR_W > MACRO_ADDR_W) begin : g_rows
    assign wr_word = wr_addr[MACRO_ADDR_W-1:0];
    assign wr_row  = wr_addr[ADDR_W-1:MACRO_ADDR_W];
    assign rd_word = rd_addr[MACRO_ADDR_W-1:0];
    assign rd_row  = rd_addr[ADDR_W-1:MACRO_ADDR_W];
  end else begin : g_one_row
    // Zero-filled rather than cast, which would be a no-op at a depth of 65
    // to 128 words
    always_comb begin
      wr_word = '0;
      wr_word[ADDR_W-1:0] = wr_addr;
      rd_word = '0;
      rd_word[ADDR_W-1:0] = rd_addr;
    end

    assign wr_row = '0;
    assign rd_row = '0;
  end

  logic [TILE_W-1:0] wr_tile;

  always_comb begin
    wr_tile = '0;
    wr_tile[WIDTH-1:0] = wr_data;
  end

  // Macro array
  logic [TILE_W-1:0] row_rdata[ROWS];

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_write;
    logic row_read;

    localparam logic [ROW_W-1:0] ROW = ROW_W'(r);

    assign row_write = wr_enable && (wr_row == ROW);
    assign row_read  = rd_enable && (rd_row == ROW);

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      fakeregfile_128x64 u_macro (
          .wclk     (wr_clk),
          .wen_in   (row_write),
          .waddr_in (wr_word),
          .wdata_in (wr_tile[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}}),
          .rclk     (rd_clk),
          .ren_in   (row_read),
          .raddr_in (rd_word),
          .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // Read row select
  logic [ROW_W-1:0] read_row_q;

  always_ff @(posedge rd_clk) begin
    if (rd_enable) begin
      read_row_q <= rd_row;
    end
  end

  // Columns past WIDTH are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TILE_W-1:0] rd_tile;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    rd_tile = '0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      if (read_row_q == ROW_W'(r)) begin
        rd_tile = row_rdata[r];
      end
    end
  end

  assign rd_data = rd_tile[WIDTH-1:0];

endmodule

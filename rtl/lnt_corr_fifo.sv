// Synchronous FIFO with flop storage and the head entry shown at the output
module lnt_corr_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,

    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  if ((DEPTH < 2) || ((1 << ADDR_W) != DEPTH)) begin : g_depth_check
    $error("lnt_corr_fifo needs a power-of-two depth of at least two");
  end

  // Pointers carry one wrap bit above the index
  logic [ADDR_W:0] wr_ptr_q;
  logic [ADDR_W:0] rd_ptr_q;
  logic [DEPTH-1:0][WIDTH-1:0] entries_q;

  logic full;
  logic empty;
  logic write;
  logic read;

  assign full = (wr_ptr_q[ADDR_W] != rd_ptr_q[ADDR_W]) &&
      (wr_ptr_q[ADDR_W-1:0] == rd_ptr_q[ADDR_W-1:0]);
  assign empty = wr_ptr_q == rd_ptr_q;
  assign write = wr_valid && !full;
  assign read = rd_valid && rd_ready;

  assign wr_ready = !full;
  assign rd_valid = !empty;
  assign rd_data = entries_q[rd_ptr_q[ADDR_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      entries_q[wr_ptr_q[ADDR_W-1:0]] <= wr_data;
    end
  end

endmodule

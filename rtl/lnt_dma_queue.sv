// Small flop FIFO whose head sits in entry 0, so the outputs come straight from
// a register. Entries shift down on a pop.
module lnt_dma_queue #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             full,

    output logic             head_valid,
    output logic [WIDTH-1:0] head,
    input  logic             pop,

    output logic [LEVEL_W-1:0] level
);

  if (DEPTH < 2) begin : g_depth_check
    $error("lnt_dma_queue needs a depth of at least two");
  end

  logic [DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [LEVEL_W-1:0] level_q;
  logic [LEVEL_W-1:0] write_index;

  assign full = level_q == LEVEL_W'(DEPTH);
  assign head_valid = level_q != '0;
  assign head = entry_q[0];
  assign level = level_q;
  assign write_index = level_q - LEVEL_W'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // The entries are reset too, because the head drives ports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (push && (write_index == LEVEL_W'(i))) begin
          entry_q[i] <= push_data;
        end else if (pop && (i + 1 < DEPTH)) begin
          entry_q[i] <= entry_q[i+1];
        end
      end
    end
  end

endmodule

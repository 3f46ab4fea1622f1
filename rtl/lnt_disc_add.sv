// Adder over two register stages, cut into chunks of CHUNK_W bits. The first
// stage adds every chunk, those above the lowest both without and with a
// carry in, and the second picks each chunk by the carry out of the chunk
// below, so no stage holds a carry chain longer than one chunk. The sum
// appears two cycles after the operands.
module lnt_disc_add #(
    parameter int unsigned WIDTH   = 66,
    parameter int unsigned CHUNK_W = 22
) (
    input logic clk,

    input  logic                    subtract,
    input  logic signed [WIDTH-1:0] a,
    input  logic signed [WIDTH-1:0] b,
    output logic signed [WIDTH-1:0] sum
);

  localparam int unsigned CHUNKS = (WIDTH + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned TOP_W = WIDTH - (CHUNKS - 1) * CHUNK_W;
  localparam int unsigned TOP_LSB = WIDTH - TOP_W;

  if (CHUNKS < 3) begin : g_width_check
    $error("lnt_disc_add needs more than two chunks");
  end

  logic signed [WIDTH-1:0] b_in;
  logic [CHUNK_W:0] bottom_q;
  logic [CHUNK_W:0] plain_q[1:CHUNKS-2];
  logic [CHUNK_W:0] carried_q[1:CHUNKS-2];
  logic [TOP_W-1:0] top_plain_q;
  logic [TOP_W-1:0] top_carried_q;
  logic [CHUNK_W:0] chosen[1:CHUNKS-2];
  logic [WIDTH-1:0] joined;

  assign b_in = subtract ? ~b : b;

  // Chunk sums
  always_ff @(posedge clk) begin
    bottom_q <= {1'b0, a[CHUNK_W-1:0]} + {1'b0, b_in[CHUNK_W-1:0]} + (CHUNK_W + 1)'(subtract);
    for (int unsigned k = 1; k < CHUNKS - 1; k++) begin
      plain_q[k] <= {1'b0, a[k*CHUNK_W+:CHUNK_W]} + {1'b0, b_in[k*CHUNK_W+:CHUNK_W]};
      carried_q[k] <= {1'b0, a[k*CHUNK_W+:CHUNK_W]} + {1'b0, b_in[k*CHUNK_W+:CHUNK_W]} +
          (CHUNK_W + 1)'(1'b1);
    end
    top_plain_q   <= a[WIDTH-1:TOP_LSB] + b_in[WIDTH-1:TOP_LSB];
    top_carried_q <= a[WIDTH-1:TOP_LSB] + b_in[WIDTH-1:TOP_LSB] + TOP_W'(1'b1);
  end

  // Carry select
  always_comb begin
    joined[CHUNK_W-1:0] = bottom_q[CHUNK_W-1:0];
    chosen[1] = bottom_q[CHUNK_W] ? carried_q[1] : plain_q[1];
    joined[CHUNK_W+:CHUNK_W] = chosen[1][CHUNK_W-1:0];
    for (int unsigned k = 2; k < CHUNKS - 1; k++) begin
      chosen[k] = chosen[k-1][CHUNK_W] ? carried_q[k] : plain_q[k];
      joined[k*CHUNK_W+:CHUNK_W] = chosen[k][CHUNK_W-1:0];
    end
    joined[WIDTH-1:TOP_LSB] = chosen[CHUNKS-2][CHUNK_W] ? top_carried_q : top_plain_q;
  end

  always_ff @(posedge clk) begin
    sum <= signed'(joined);
  end

endmodule

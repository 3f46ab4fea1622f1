// Adder split over two register stages, low half first. The sum appears two
// cycles after the operands.
module lnt_disc_add #(
    parameter int unsigned WIDTH = 66,
    parameter int unsigned LOW_W = 33
) (
    input logic clk,

    input  logic                    subtract,
    input  logic signed [WIDTH-1:0] a,
    input  logic signed [WIDTH-1:0] b,
    output logic signed [WIDTH-1:0] sum
);

  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic signed [WIDTH-1:0] b_in;
  logic [LOW_W:0] low_q;
  logic [HIGH_W-1:0] a_high_q;
  logic [HIGH_W-1:0] b_high_q;

  assign b_in = subtract ? ~b : b;

  // Low half with its carry
  always_ff @(posedge clk) begin
    low_q <= {1'b0, a[LOW_W-1:0]} + {1'b0, b_in[LOW_W-1:0]} + (LOW_W + 1)'(subtract);
    a_high_q <= a[WIDTH-1:LOW_W];
    b_high_q <= b_in[WIDTH-1:LOW_W];
  end

  // High half
  always_ff @(posedge clk) begin
    sum <= signed'({a_high_q + b_high_q + HIGH_W'(low_q[LOW_W]), low_q[LOW_W-1:0]});
  end

endmodule

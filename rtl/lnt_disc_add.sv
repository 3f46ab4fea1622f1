// Adder split over two register stages. The first stage adds the low half
// and forms both possible high halves, and the second picks one by the carry
// of the low half, so no carry chain runs through the second stage. The sum
// appears two cycles after the operands.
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
  logic [HIGH_W-1:0] high_q;
  logic [HIGH_W-1:0] high_carry_q;

  assign b_in = subtract ? ~b : b;

  // Low half with its carry, high half without and with a carry in
  always_ff @(posedge clk) begin
    low_q <= {1'b0, a[LOW_W-1:0]} + {1'b0, b_in[LOW_W-1:0]} + (LOW_W + 1)'(subtract);
    high_q <= a[WIDTH-1:LOW_W] + b_in[WIDTH-1:LOW_W];
    high_carry_q <= a[WIDTH-1:LOW_W] + b_in[WIDTH-1:LOW_W] + HIGH_W'(1'b1);
  end

  // Carry select
  always_ff @(posedge clk) begin
    sum <= signed'({low_q[LOW_W] ? high_carry_q : high_q, low_q[LOW_W-1:0]});
  end

endmodule

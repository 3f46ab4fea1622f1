// Event counter checked against a plain saturating reference
module lnt_reg_counter_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned INC_W = 4,
    parameter int unsigned LOW_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [INC_W-1:0] inc,
    input logic carry,
    input logic [WIDTH-LOW_W-1:0] high,
    input logic [WIDTH-LOW_W-1:0] high_plus_one,
    input logic high_full,
    input logic [WIDTH-1:0] value
);

  localparam logic [WIDTH:0] MAX_VALUE = {1'b0, {WIDTH{1'b1}}};

  logic [WIDTH-1:0] reference;
  logic [  WIDTH:0] reference_sum;

  assign reference_sum = {1'b0, reference} + (WIDTH + 1)'(inc);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reference <= '0;
    end else if (clear) begin
      reference <= WIDTH'(inc);
    end else if (reference_sum > MAX_VALUE) begin
      reference <= '1;
    end else begin
      reference <= reference_sum[WIDTH-1:0];
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // The look-ahead registers must be current whenever the low part carries
  a_look_ahead :
  assert property (disable iff (!rst_n)
      carry |-> high_plus_one == high + 1'b1 && high_full == &high);

  a_value :
  assert property (disable iff (!rst_n) value == reference);

  c_saturated :
  cover property (disable iff (!rst_n) value == '1 && inc != '0);

endmodule

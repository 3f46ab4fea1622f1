// Saturating event counter whose clear keeps the increment of its own cycle
//
// The low part takes the increment and the high part takes its carry. The high part's next value
// and its all-ones flag are registered a cycle ahead, so no full-width carry chain sits in front
// of the register. They are stale for one cycle after the high part changes, which is safe because
// the low part cannot carry twice in two cycles while 2 * (2^INC_W - 1) < 2^LOW_W.
module lnt_reg_counter #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned INC_W = 4,
    parameter int unsigned LOW_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [INC_W-1:0] inc,
    output logic [WIDTH-1:0] value
);

  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  if (2 * ((1 << INC_W) - 1) >= (1 << LOW_W)) begin : g_width_check
    $error("lnt_reg_counter needs 2 * (2^INC_W - 1) < 2^LOW_W");
  end

  logic [LOW_W-1:0] low;
  logic [HIGH_W-1:0] high;
  logic [HIGH_W-1:0] high_plus_one;
  logic high_full;
  logic [LOW_W:0] low_sum;
  logic carry;

  assign low_sum = {1'b0, low} + (LOW_W + 1)'(inc);
  assign carry   = low_sum[LOW_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low  <= '0;
      high <= '0;
    end else if (clear) begin
      low  <= LOW_W'(inc);
      high <= '0;
    end else if (carry && high_full) begin
      low  <= '1;
      high <= '1;
    end else begin
      low <= low_sum[LOW_W-1:0];
      if (carry) begin
        high <= high_plus_one;
      end
    end
  end

  // Look-ahead for the high part
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_plus_one <= HIGH_W'(1);
      high_full <= 1'b0;
    end else begin
      high_plus_one <= high + 1'b1;
      high_full <= &high;
    end
  end

  assign value = {high, low};

endmodule

// One single-port RAM in both views
module lnt_ram_view_1p #(
    parameter int unsigned DEPTH = 8192,
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    ref int unsigned errors,
    ref int unsigned compares
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              enable;
  logic              write;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] model_rdata;
  logic [ WIDTH-1:0] macro_rdata;
  bit                written        [DEPTH];
  bit                check_q = 1'b0;

  lnt_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk   (clk),
      .enable(enable),
      .write (write),
      .addr  (addr),
      .wdata (wdata),
      .rdata (model_rdata)
  );

  lnt_ram_1p_macro #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_macro (
      .clk   (clk),
      .enable(enable),
      .write (write),
      .addr  (addr),
      .wdata (wdata),
      .rdata (macro_rdata)
  );

  // Addresses fall in 32 small windows spread over the depth, so reads find
  // written words and every row of macros is used
  always @(negedge clk) begin
    enable = ($urandom_range(3) != 0);
    write  = ($urandom_range(1) != 0);
    addr   = ADDR_W'($urandom_range(31) * (DEPTH / 32) + $urandom_range(7));
    for (int unsigned w = 0; w < WIDTH; w += 32) begin
      wdata[w+:32] = $urandom();
    end
  end

  always @(posedge clk) begin
    if (check_q) begin
      compares++;
      if (macro_rdata !== model_rdata) begin
        errors++;
        $error("%m: read %h, model %h", macro_rdata, model_rdata);
      end
    end
    check_q <= enable && written[addr];
    if (enable && write) begin
      written[addr] <= 1'b1;
    end
  end

endmodule

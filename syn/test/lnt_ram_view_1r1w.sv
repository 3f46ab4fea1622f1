// One two-port RAM in both views, both ports on one clock
module lnt_ram_view_1r1w #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 64
) (
    input logic clk,
    ref int unsigned errors,
    ref int unsigned compares
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              wr_enable;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_enable;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] model_rdata;
  logic [ WIDTH-1:0] macro_rdata;
  bit                written        [DEPTH];
  bit                check_q = 1'b0;

  lnt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .wr_clk   (clk),
      .wr_enable(wr_enable),
      .wr_addr  (wr_addr),
      .wr_data  (wr_data),
      .rd_clk   (clk),
      .rd_enable(rd_enable),
      .rd_addr  (rd_addr),
      .rd_data  (model_rdata)
  );

  lnt_ram_1r1w_macro #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_macro (
      .wr_clk   (clk),
      .wr_enable(wr_enable),
      .wr_addr  (wr_addr),
      .wr_data  (wr_data),
      .rd_clk   (clk),
      .rd_enable(rd_enable),
      .rd_addr  (rd_addr),
      .rd_data  (macro_rdata)
  );

  always @(negedge clk) begin
    wr_enable = ($urandom_range(1) != 0);
    wr_addr   = ADDR_W'($urandom_range(DEPTH - 1));
    rd_enable = ($urandom_range(3) != 0);
    rd_addr   = ADDR_W'($urandom_range(DEPTH - 1));
    for (int unsigned w = 0; w < WIDTH; w += 32) begin
      wr_data[w+:32] = $urandom();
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
    check_q <= rd_enable && written[rd_addr] && !(wr_enable && wr_addr == rd_addr);
    if (wr_enable) begin
      written[wr_addr] <= 1'b1;
    end
  end

endmodule

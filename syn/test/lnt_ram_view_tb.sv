// Random reads and writes on each macro-tiled RAM of the design beside the
// flop model of its wrapper. Only words that have been written are compared,
// and a read of the word written in the same cycle is skipped.
module lnt_ram_view_tb;

  localparam int unsigned OPERATIONS = 20000;

  logic clk = 1'b0;
  int unsigned errors = 0;
  int unsigned compares = 0;

  always #1 clk = ~clk;

  lnt_ram_view_1p #(
      .DEPTH(65536),
      .WIDTH(32)
  ) u_code (
      .clk(clk),
      .errors(errors),
      .compares(compares)
  );

  lnt_ram_view_1p #(
      .DEPTH(4096),
      .WIDTH(32)
  ) u_sec (
      .clk(clk),
      .errors(errors),
      .compares(compares)
  );

  lnt_ram_view_1p #(
      .DEPTH(8192),
      .WIDTH(32)
  ) u_snapshot (
      .clk(clk),
      .errors(errors),
      .compares(compares)
  );

  lnt_ram_view_1r1w #(
      .DEPTH(24),
      .WIDTH(785)
  ) u_sum (
      .clk(clk),
      .errors(errors),
      .compares(compares)
  );

  lnt_ram_view_1r1w #(
      .DEPTH(32),
      .WIDTH(1008)
  ) u_queue (
      .clk(clk),
      .errors(errors),
      .compares(compares)
  );

  lnt_ram_view_1r1w #(
      .DEPTH(1024),
      .WIDTH(64)
  ) u_words (
      .clk(clk),
      .errors(errors),
      .compares(compares)
  );

  lnt_ram_view_1r1w #(
      .DEPTH(320),
      .WIDTH(32)
  ) u_replica (
      .clk(clk),
      .errors(errors),
      .compares(compares)
  );

  lnt_ram_view_1r1w #(
      .DEPTH(512),
      .WIDTH(32)
  ) u_sums (
      .clk(clk),
      .errors(errors),
      .compares(compares)
  );

  lnt_ram_view_1r1w #(
      .DEPTH(120),
      .WIDTH(64)
  ) u_nco_snap (
      .clk(clk),
      .errors(errors),
      .compares(compares)
  );

  initial begin
    repeat (OPERATIONS) @(posedge clk);
    @(negedge clk);
    if (errors != 0 || compares == 0) begin
      $error("RAM views: %0d mismatches in %0d compares", errors, compares);
    end else begin
      $display("PASS: test ram_views, %0d compares", compares);
    end
    $finish;
  end

endmodule

// Scoreboard and protocol assertions for a FIFO with one clock or two
module lnt_fifo_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned READ_LATENCY = 0
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_push,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_flush,
    input logic             rd_pop,
    input logic [WIDTH-1:0] rd_data
);

  localparam int unsigned MODEL_DEPTH = 4 * DEPTH;

  if (READ_LATENCY > 1) begin : g_latency_check
    $error("lnt_fifo_chk takes a read latency of zero or one");
  end

  // Model of the contents. The counts run from time zero and a writer reset
  // leaves them alone, because the entries it strands stay in the FIFO until
  // the reader flushes them.
  logic [WIDTH-1:0] model[MODEL_DEPTH];
  int unsigned pushed;
  int unsigned popped;
  int occupancy;

  initial begin
    pushed = 0;
    popped = 0;
  end

  always @(posedge wr_clk) begin
    if (wr_rst_n && wr_push) begin
      model[pushed%MODEL_DEPTH] <= wr_data;
      pushed <= pushed + 1;
    end
  end

  always @(posedge rd_clk) begin
    if (!rd_rst_n || rd_flush) begin
      popped <= pushed;
    end else if (rd_pop) begin
      popped <= popped + 1;
    end
  end

  assign occupancy = int'(pushed - popped);

  // Protocol
  a_push_known :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !$isunknown(wr_push));

  a_pop_known :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !$isunknown(rd_pop));

  a_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_push |-> occupancy < int'(DEPTH));

  a_no_underflow :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_pop |-> occupancy > 0);

  a_no_pop_in_flush :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_flush |-> !rd_pop);

  c_full :
  cover property (@(posedge wr_clk) disable iff (!wr_rst_n) occupancy == int'(DEPTH));

  // Data order
  if (READ_LATENCY == 0) begin : g_same_cycle
    a_data :
    assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
        rd_pop |-> rd_data == model[popped%MODEL_DEPTH]);
  end else begin : g_next_cycle
    logic check_q;
    logic [WIDTH-1:0] expected_q;

    always @(posedge rd_clk) begin
      check_q <= rd_rst_n && rd_pop;
      expected_q <= model[popped%MODEL_DEPTH];
    end

    a_data :
    assert property (@(posedge rd_clk) disable iff (!rd_rst_n) check_q |-> rd_data == expected_q);
  end

endmodule

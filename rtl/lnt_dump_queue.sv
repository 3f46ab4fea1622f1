// Record queue in a two-port RAM with a registered head. An entry read from the
// RAM can be discarded by the owner (load_drop) before it reaches the head, so a
// record that is presented on the output is never withdrawn. The owner decides
// on the key, the top KEY_W bits of the entry. The level counts every entry
// held, including a read in flight and the head.
module lnt_dump_queue #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 32,
    parameter  int unsigned KEY_W   = 8,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    output logic [LEVEL_W-1:0] level,

    // Entry leaving the RAM, one cycle after its read
    output logic             load_valid,
    output logic [KEY_W-1:0] load_key,
    input  logic             load_drop,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [LEVEL_W-1:0] stored_q;
  logic [LEVEL_W-1:0] level_q;
  logic inflight_q;
  logic head_valid_q;
  logic [WIDTH-1:0] head_data_q;

  logic [WIDTH-1:0] load_data;
  logic pop;
  logic read_issue;
  logic load_keep;
  logic dropped;

  assign pop = head_valid_q && out_ready;
  assign read_issue = (stored_q != '0) && !inflight_q && (!head_valid_q || pop);
  assign load_valid = inflight_q;
  assign load_keep = inflight_q && !load_drop;
  assign dropped = inflight_q && load_drop;

  assign load_key = load_data[WIDTH-1-:KEY_W];
  assign level = level_q;
  assign out_valid = head_valid_q;
  assign out_data = head_data_q;

  // Storage
  lnt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .wr_clk   (clk),
      .wr_enable(push),
      .wr_addr  (write_ptr_q),
      .wr_data  (push_data),
      .rd_clk   (clk),
      .rd_enable(read_issue),
      .rd_addr  (read_ptr_q),
      .rd_data  (load_data)
  );

  // Pointers and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      level_q <= '0;
      inflight_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (read_issue) begin
        read_ptr_q <= (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      stored_q <= stored_q + LEVEL_W'(push) - LEVEL_W'(read_issue);
      level_q <= level_q + LEVEL_W'(push) - LEVEL_W'(pop) - LEVEL_W'(dropped);
      inflight_q <= read_issue;
    end
  end

  // Head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (load_keep) begin
      head_valid_q <= 1'b1;
    end else if (pop) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_keep) begin
      head_data_q <= load_data;
    end
  end

endmodule

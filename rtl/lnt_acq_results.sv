// Result FIFO of host requests, four entries in flops
module lnt_acq_results
  import lnt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         push,
    input host_result_t push_result,

    input  logic                       pop,
    output logic                       head_valid,
    output host_result_t               head,
    output logic         [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = $clog2(RESULT_DEPTH);

  host_result_t slot_q[RESULT_DEPTH];
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic do_pop;

  assign do_pop = pop && (count_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (do_pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(do_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      slot_q[write_ptr_q] <= push_result;
    end
  end

  assign head_valid = count_q != '0;
  assign head = head_valid ? slot_q[read_ptr_q] : '0;
  assign count = count_q;

endmodule

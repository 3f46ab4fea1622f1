// Cover points of the DMA burst planner and response trackers: how a burst
// ends, why a record is dropped, and write errors per ring
module lnt_dma_cov
  import lnt_dma_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 burst_go,
    input logic                 last,
    input logic                 wrap,
    input logic                 at_boundary,
    input logic                 at_limit,
    input logic                 drop_go,
    input logic                 room,
    input logic                 in_range,
    input logic                 stopped,
    input logic [NUM_RINGS-1:0] resp_error
);

  logic [1:0] cut;
  logic [1:0] drop_cause;

  // Why a burst ends: the record, the ring end, a 4 KB boundary, the length
  always_comb begin
    if (wrap) begin
      cut = 2'd1;
    end else if (at_boundary && !last) begin
      cut = 2'd2;
    end else if (at_limit && !last) begin
      cut = 2'd3;
    end else begin
      cut = 2'd0;
    end
    if (!in_range) begin
      drop_cause = 2'd1;
    end else if (stopped) begin
      drop_cause = 2'd2;
    end else if (!room) begin
      drop_cause = 2'd3;
    end else begin
      drop_cause = 2'd0;
    end
  end

  // The Verilator build declares members of its own in every covergroup and
  // leaves them unused, so its lint is off for the covergroups
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup burst_cg;
    cut_cp: coverpoint cut {
      bins record_end = {0};
      bins ring_wrap = {1};
      bins split_4k = {2};
      bins length_limit = {3};
    }
  endgroup

  covergroup drop_cg;
    cause_cp: coverpoint drop_cause {
      bins out_of_range = {1};
      bins ring_stopped = {2};
      bins ring_full = {3};
    }
  endgroup

  covergroup error_cg;
    ring_cp: coverpoint resp_error {
      bins ring0 = {2'b01};
      bins ring1 = {2'b10};
    }
  endgroup

  burst_cg bursts = new();
  drop_cg drops = new();
  error_cg errors = new();
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (burst_go) begin
        bursts.sample();
      end
      if (drop_go) begin
        drops.sample();
      end
      if (resp_error != '0) begin
        errors.sample();
      end
    end
  end

endmodule

// Slot scheduler. A round of ten cycles starts whenever a sample is waiting,
// and the sample is held for the whole round. Cycles 0 to 7 read slots 0 to 7
// in every lane, and the last cycle of a round may already take the next
// sample, so rounds run back to back while the FIFO has samples.
module lnt_nco_sched
  import lnt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sample stream
    input  logic                       smp_valid,
    output logic                       smp_ready,
    input  logic signed [SAMPLE_W-1:0] smp_i,
    input  logic signed [SAMPLE_W-1:0] smp_q,
    input  logic        [ INDEX_W-1:0] smp_index,

    // Round
    output logic                       take,
    output logic                       rd_valid,
    output logic        [  SLOT_W-1:0] rd_slot,
    output logic signed [SAMPLE_W-1:0] round_i,
    output logic signed [SAMPLE_W-1:0] round_q,
    output logic        [ INDEX_W-1:0] round_index,
    output logic        [ INDEX_W-1:0] next_index
);

  localparam int unsigned CYCLE_W = $clog2(ROUND_CYCLES);
  localparam logic [CYCLE_W-1:0] CYCLE_LAST = CYCLE_W'(ROUND_CYCLES - 1);
  localparam logic [CYCLE_W-1:0] CYCLE_READS = CYCLE_W'(NUM_SLOTS);

  logic live_q;
  logic in_round_q;
  logic [CYCLE_W-1:0] cycle_q;
  logic signed [SAMPLE_W-1:0] i_q;
  logic signed [SAMPLE_W-1:0] q_q;
  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] next_index_q;

  // Ready stays low in reset and rises in the first cycle after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign smp_ready = live_q && (!in_round_q || (cycle_q == CYCLE_LAST));
  assign take = smp_valid && smp_ready;

  // Round counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_round_q <= 1'b0;
      cycle_q <= '0;
      next_index_q <= '0;
    end else if (take) begin
      in_round_q <= 1'b1;
      cycle_q <= '0;
      next_index_q <= smp_index + 1'b1;
    end else if (in_round_q) begin
      if (cycle_q == CYCLE_LAST) begin
        in_round_q <= 1'b0;
      end else begin
        cycle_q <= cycle_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      i_q <= '0;
      q_q <= '0;
      index_q <= '0;
    end else if (take) begin
      i_q <= smp_i;
      q_q <= smp_q;
      index_q <= smp_index;
    end
  end

  assign rd_valid = in_round_q && (cycle_q < CYCLE_READS);
  assign rd_slot = cycle_q[SLOT_W-1:0];
  assign round_i = i_q;
  assign round_q = q_q;
  assign round_index = index_q;
  assign next_index = next_index_q;

endmodule

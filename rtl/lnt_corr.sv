// Correlator unit: three engines, one per slot stream, each with its own
// partial-sum FIFO toward the integrate-and-dump unit. Pushes lost at a full
// FIFO are counted here for all three engines.
module lnt_corr
  import lnt_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    lnt_slot_if.sink   slot,
    lnt_psum_if.source psum,
    lnt_event_if.corr  events
);

  logic [NUM_ENGINES-1:0] overflow;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    lnt_corr_engine #(
        .ENGINE(e)
    ) u_engine (
        .clk      (clk_core),
        .rst_n    (rst_core_n),
        .in_valid (slot.valid[e]),
        .in_slot  (slot.slot[e]),
        .out_valid(psum.valid[e]),
        .out_ready(psum.ready[e]),
        .out_psum (psum.psum[e]),
        .overflow (overflow[e])
    );
  end

  // Lost pushes of this cycle
  always_comb begin
    events.psum_overflow = '0;
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      events.psum_overflow = events.psum_overflow + EVENT_INC_W'(overflow[e]);
    end
  end

endmodule

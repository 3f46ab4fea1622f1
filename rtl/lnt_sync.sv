// Flop-chain synchronizer for signals that enter a clock domain
module lnt_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  if (STAGES < 2) begin : g_stages_check
    $error("lnt_sync needs at least two stages");
  end

  // Every bit is synchronized on its own, so a bus must be Gray coded or held
  // stable by a handshake while it crosses. Synthesis builds the chain from
  // ordinary library flops like any other register, since the library has no
  // synchronizer cell. The SDC bounds the paths into the first flop.
  logic [WIDTH-1:0] chain_q[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < STAGES; s++) begin
        chain_q[s] <= RESET_VALUE;
      end
    end else begin
      chain_q[0] <= d;
      for (int unsigned s = 1; s < STAGES; s++) begin
        chain_q[s] <= chain_q[s-1];
      end
    end
  end

  assign q = chain_q[STAGES-1];

endmodule

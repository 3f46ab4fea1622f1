// Simulation model of the ASAP7 fakeram7_2048x39 macro (one port, no write mask)
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] array_q[2048];

  // A write reads the old word, and a cycle without chip enable leaves the
  // output unknown.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        array_q[addr_in] <= wd_in;
      end
      rd_out <= array_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

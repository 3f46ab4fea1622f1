// Simulation model of the ASAP7 fakeregfile_128x64 macro (one write and one
// read port, each on its own clock, bit write mask)
module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] array_q[128];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      array_q[waddr_in] <= (array_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the word being written in the same cycle is undefined, as it is
  // in the wrapper.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= array_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule

// Held-response assertions of the register-slave cell
module lnt_reg_slave_chk (
    input logic clk,
    input logic rst_n,

    input logic access,
    input logic error,
    input logic hold,
    input logic stall,
    input logic held_q,
    input logic held_done,
    input logic req_ready,
    input logic rsp_valid
);

  default clocking cb @(posedge clk);
  endclocking

  // A held access is answered by held_done alone, and nothing is taken meanwhile
  a_held_silent :
  assert property (disable iff (!rst_n) access && hold && !error |=> held_q && !rsp_valid);

  a_done_when_held :
  assert property (disable iff (!rst_n) held_done |-> held_q);

  a_held_answered :
  assert property (disable iff (!rst_n) held_q && held_done |=> rsp_valid && !held_q);

  a_no_request_while_held :
  assert property (disable iff (!rst_n) held_q || stall |-> !req_ready);

  c_held :
  cover property (disable iff (!rst_n) held_q && held_done);

endmodule

// Pull-in from the handoff envelope to coherent lock, on the loop-path testbench
module lnt_target4_tb;
  lnt_loop_tb #(.SCENARIO(3)) bench ();
endmodule

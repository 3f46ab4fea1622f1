// Loop bandwidths at the ends of their ranges against the floating-point loops, on the loop-path testbench
module lnt_loopends_tb;
  lnt_loop_tb #(.SCENARIO(4)) bench ();
endmodule

// Range jitter against the floating-point loops and the subcarrier chip, on the loop-path testbench
module lnt_target3_tb;
  lnt_loop_tb #(.SCENARIO(2)) bench ();
endmodule

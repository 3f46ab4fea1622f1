// Pull-in trials at the requirement's 40 dB-Hz, on the loop-path testbench
module lnt_pullin_tb;
  lnt_loop_tb #(.SCENARIO(1)) bench ();
endmodule

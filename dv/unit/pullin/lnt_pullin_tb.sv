// Pull-in trials at the requirement's 40 dB-Hz, on the loop-path testbench
module lnt_pullin_tb;
  lnt_loop_tb #(.TARGET_ONLY(1'b1)) bench ();
endmodule

// Cover points of the integrations of one NCO lane: each mode against the
// length N of the integration that closes at a dump
module lnt_nco_cov
  import lnt_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                dump,
    input mode_e               mode,
    input logic [EPOCHS_W-1:0] epochs
);

  // The Verilator build declares members of its own in every covergroup and
  // leaves them unused, so its lint is off for the covergroups
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup length_cg with function sample (mode_e lane_mode, logic [EPOCHS_W-1:0] lane_epochs);
    mode_cp: coverpoint lane_mode {
      bins b1i_legacy = {MODE_B1I_LEGACY};
      bins b1i_bpsk_like = {MODE_B1I_BPSK_LIKE};
      bins b1c_pilot = {MODE_B1C_PILOT};
      bins b1c_data_pilot = {MODE_B1C_DATA_PILOT};
      bins joint = {MODE_JOINT};
    }
    epochs_cp: coverpoint lane_epochs {
      bins n1 = {1};
      bins n2 = {2};
      bins n4 = {4};
      bins n5 = {5};
      bins n10 = {10};
      bins n20 = {20};
      bins other = {3, [6:9], [11:19]};
    }
    mode_epochs: cross mode_cp, epochs_cp;
  endgroup

  length_cg lengths = new();
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (rst_n && dump) begin
      lengths.sample(mode, epochs);
    end
  end

endmodule

// Cover points of the sequencer: each state and each transition of the state
// table, sampled for every channel whose state changes
module lnt_chan_seq_cov
  import lnt_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input chan_state_e [NUM_CHANNELS-1:0] state
);

  chan_state_e [NUM_CHANNELS-1:0] last_q;

  // The Verilator build declares members of its own in every covergroup and
  // leaves them unused, so its lint is off for the covergroups
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup transitions_cg with function sample (chan_state_e to, logic [7:0] step);
    state_cp: coverpoint to {
      bins idle = {STATE_IDLE};
      bins handoff = {STATE_HANDOFF};
      bins pull_in = {STATE_PULL_IN};
      bins pll_lock = {STATE_PLL_LOCK};
      bins sc_enable = {STATE_SC_ENABLE};
      bins ambiguity = {STATE_AMBIGUITY};
      bins coherent = {STATE_COHERENT};
      bins fallback = {STATE_FALLBACK};
      bins reacq = {STATE_REACQ};
    }
    step_cp: coverpoint step {
      bins idle_handoff = {{STATE_IDLE, STATE_HANDOFF}};
      bins idle_reacq = {{STATE_IDLE, STATE_REACQ}};
      bins handoff_pull_in = {{STATE_HANDOFF, STATE_PULL_IN}};
      bins handoff_idle = {{STATE_HANDOFF, STATE_IDLE}};
      bins pull_in_pll_lock = {{STATE_PULL_IN, STATE_PLL_LOCK}};
      bins pull_in_reacq = {{STATE_PULL_IN, STATE_REACQ}};
      bins pll_lock_sc_enable = {{STATE_PLL_LOCK, STATE_SC_ENABLE}};
      bins pll_lock_reacq = {{STATE_PLL_LOCK, STATE_REACQ}};
      bins sc_enable_ambiguity = {{STATE_SC_ENABLE, STATE_AMBIGUITY}};
      bins sc_enable_fallback = {{STATE_SC_ENABLE, STATE_FALLBACK}};
      bins sc_enable_reacq = {{STATE_SC_ENABLE, STATE_REACQ}};
      bins ambiguity_coherent = {{STATE_AMBIGUITY, STATE_COHERENT}};
      bins ambiguity_fallback = {{STATE_AMBIGUITY, STATE_FALLBACK}};
      bins ambiguity_reacq = {{STATE_AMBIGUITY, STATE_REACQ}};
      bins coherent_fallback = {{STATE_COHERENT, STATE_FALLBACK}};
      bins coherent_reacq = {{STATE_COHERENT, STATE_REACQ}};
      bins fallback_sc_enable = {{STATE_FALLBACK, STATE_SC_ENABLE}};
      bins fallback_reacq = {{STATE_FALLBACK, STATE_REACQ}};
      bins tracking_idle = {{STATE_PULL_IN, STATE_IDLE}, {STATE_PLL_LOCK, STATE_IDLE},
                            {STATE_SC_ENABLE, STATE_IDLE}, {STATE_AMBIGUITY, STATE_IDLE},
                            {STATE_COHERENT, STATE_IDLE}, {STATE_FALLBACK, STATE_IDLE}};
      bins reacq_handoff = {{STATE_REACQ, STATE_HANDOFF}};
      bins reacq_idle = {{STATE_REACQ, STATE_IDLE}};
    }
  endgroup

  transitions_cg transitions = new();
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q <= '{default: STATE_IDLE};
    end else begin
      last_q <= state;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (state[c] != last_q[c]) begin
          transitions.sample(state[c], {last_q[c], state[c]});
        end
      end
    end
  end

endmodule

// Channel starts of the sequencer at a handoff, to lnt_nco
interface lnt_handoff_if;
  import lnt_pkg::*;

  // A start with its staged context; both carrier phases are 0
  logic valid;
  logic ready;
  handoff_t start;
  // valid with ready: the start was refused for a reason a host GO would get
  // SLVERR for, and nothing happens
  logic refused;

  // Sample index of the latest sample the slot scheduler took (I of the handoff)
  logic [INDEX_W-1:0] index;

  modport seq(output valid, input ready, output start, input refused, input index);

  modport nco(input valid, output ready, input start, output refused, output index);
endinterface

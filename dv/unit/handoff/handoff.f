rtl/lnt_pkg.sv
rtl/lnt_nco_pkg.sv
rtl/lnt_chan_seq_handoff.sv
rtl/lnt_nco_go.sv
rtl/chk/lnt_chan_seq_handoff_chk.sv
rtl/chk/lnt_bind_chan_seq_handoff.sv
dv/unit/handoff/lnt_handoff_tb.sv

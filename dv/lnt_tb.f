dv/tb/lnt_tb.sv

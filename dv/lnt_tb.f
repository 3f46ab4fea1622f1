dv/tb/lnt_tb.sv
dv/tb/lnt_tb_dump_mon.sv

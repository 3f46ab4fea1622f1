-f dv/unit/loop/loop.f
dv/unit/target3/lnt_target3_tb.sv

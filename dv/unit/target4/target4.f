-f dv/unit/loop/loop.f
dv/unit/target4/lnt_target4_tb.sv

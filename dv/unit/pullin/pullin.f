-f dv/unit/loop/loop.f
dv/unit/pullin/lnt_pullin_tb.sv

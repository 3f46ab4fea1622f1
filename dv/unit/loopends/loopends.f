-f dv/unit/loop/loop.f
dv/unit/loopends/lnt_loopends_tb.sv

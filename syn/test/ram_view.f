rtl/lnt_ram_1p.sv
rtl/lnt_ram_1r1w.sv
syn/lnt_ram_1p_macro.sv
syn/lnt_ram_1r1w_macro.sv
syn/models/fakeram7_2048x39.sv
syn/models/fakeregfile_128x64.sv
syn/test/lnt_ram_view_1p.sv
syn/test/lnt_ram_view_1r1w.sv
syn/test/lnt_ram_view_tb.sv

syn/lnt_ram_1p_macro.sv
syn/lnt_ram_1r1w_macro.sv

rtl/chk/lnt_axil_chk.sv
rtl/chk/lnt_reg_if_chk.sv
rtl/chk/lnt_reg_counter_chk.sv
rtl/chk/lnt_fifo_chk.sv
rtl/chk/lnt_smp_in_chk.sv
rtl/chk/lnt_bind.sv
rtl/chk/lnt_bind_smp.sv

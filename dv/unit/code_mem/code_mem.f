rtl/lnt_pkg.sv
rtl/lnt_code_pkg.sv
rtl/lnt_reg_if.sv
rtl/lnt_reg_slave.sv
rtl/lnt_cfg_if.sv
rtl/lnt_event_if.sv
rtl/lnt_chip_req_if.sv
rtl/lnt_slot_if.sv
rtl/lnt_start_if.sv
rtl/lnt_ram_1p.sv
rtl/lnt_code_regs.sv
rtl/lnt_code_start.sv
rtl/lnt_code_prefetch.sv
rtl/lnt_code_fill.sv
rtl/lnt_code_arb.sv
rtl/lnt_code_sec.sv
rtl/lnt_code_mem.sv
rtl/chk/lnt_reg_if_chk.sv
rtl/chk/lnt_reg_slave_chk.sv
rtl/chk/lnt_code_mem_chk.sv
rtl/chk/lnt_code_prefetch_chk.sv
rtl/chk/lnt_bind_code.sv
rtl/chk/lnt_bind_reg_slave.sv
dv/unit/code_mem/lnt_code_mem_tb.sv

[tasks]
writes
delivery
delivery_bmc

[options]
writes: mode prove
delivery: mode prove
delivery: depth 1
delivery_bmc: mode bmc
delivery_bmc: depth 24

[engines]
writes: abc pdr
delivery: smtbmc bitwuzla
delivery_bmc: smtbmc bitwuzla

[script]
writes: read_slang -D FORMAL -D LNT_ONCE_NO_DELIVERY lnt_pkg.sv lnt_nco_pkg.sv lnt_ram_1r1w.sv lnt_nco_sched.sv lnt_nco_lane.sv lnt_nco_start.sv lnt_nco_once_chk.sv lnt_nco_once_formal.sv --top lnt_nco_once_formal
delivery: read_slang -D FORMAL -D LNT_ONCE_NO_WRITES lnt_pkg.sv lnt_nco_pkg.sv lnt_ram_1r1w.sv lnt_nco_sched.sv lnt_nco_lane.sv lnt_nco_start.sv lnt_nco_once_chk.sv lnt_nco_once_formal.sv --top lnt_nco_once_formal
delivery_bmc: read_slang -D FORMAL -D LNT_ONCE_NO_WRITES lnt_pkg.sv lnt_nco_pkg.sv lnt_ram_1r1w.sv lnt_nco_sched.sv lnt_nco_lane.sv lnt_nco_start.sv lnt_nco_once_chk.sv lnt_nco_once_formal.sv --top lnt_nco_once_formal
prep -top lnt_nco_once_formal
delivery: flatten
delivery: memory_map
delivery: opt -fast
delivery: splitcells
delivery: opt_clean

[files]
../../rtl/lnt_pkg.sv
../../rtl/lnt_nco_pkg.sv
../../rtl/lnt_ram_1r1w.sv
../../rtl/lnt_nco_sched.sv
../../rtl/lnt_nco_lane.sv
../../rtl/lnt_nco_start.sv
../../rtl/chk/lnt_nco_once_chk.sv
lnt_nco_once_formal.sv

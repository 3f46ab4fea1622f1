# Constraints of lnt_top, in the units of the ASAP7 libraries (ps, fF)

set core_period 2500
set smp_period 25000

# Clocks
create_clock -name clk_core -period $core_period [get_ports clk_core]
create_clock -name clk_smp -period $smp_period [get_ports clk_smp]

set_clock_uncertainty -setup 100 [get_clocks clk_core]
set_clock_uncertainty -hold 20 [get_clocks clk_core]
set_clock_uncertainty -setup 250 [get_clocks clk_smp]
set_clock_uncertainty -hold 20 [get_clocks clk_smp]

# Clock crossings of lnt_smp_in
# The clocks are frequency-locked but have no known phase, so every path
# between them goes through a synchronizer, a handshake or the FIFO words
# behind the Gray pointers. Each such path is held to one core period. This
# keeps the bits of a pointer within one core clock of each other, and keeps
# the link state within the two core periods behind the write pointer and the
# fired toggle that their two extra synchronizer flops allow. The synthesis
# and layout summaries check every crossing group against this bound.
set_max_delay $core_period -ignore_clock_latency -from [get_clocks clk_smp] -to [get_clocks clk_core]
set_max_delay $core_period -ignore_clock_latency -from [get_clocks clk_core] -to [get_clocks clk_smp]
set_false_path -hold -from [get_clocks clk_smp] -to [get_clocks clk_core]
set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_smp]

# Port environment
set core_inputs [list \
    rst_core_n \
    s_axil_awvalid s_axil_awaddr* s_axil_awprot* \
    s_axil_wvalid s_axil_wdata* s_axil_wstrb* \
    s_axil_bready \
    s_axil_arvalid s_axil_araddr* s_axil_arprot* \
    s_axil_rready \
    m_axi_awready m_axi_wready \
    m_axi_bvalid m_axi_bid* m_axi_bresp*]
set core_outputs [list \
    s_axil_awready s_axil_wready \
    s_axil_bvalid s_axil_bresp* \
    s_axil_arready \
    s_axil_rvalid s_axil_rdata* s_axil_rresp* \
    m_axi_awvalid m_axi_awid* m_axi_awaddr* m_axi_awlen* m_axi_awsize* \
    m_axi_awburst* m_axi_awcache* m_axi_awprot* \
    m_axi_wvalid m_axi_wdata* m_axi_wstrb* m_axi_wlast \
    m_axi_bready \
    irq]
set smp_inputs [list rst_smp_n smp_i* smp_q* meas_epoch]
set smp_outputs [list time_mark]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports [concat $core_inputs $smp_inputs]]
set_load 4 [get_ports [concat $core_outputs $smp_outputs]]

# Core-domain ports
# The SoC side of the AXI ports takes 30 percent of the core period, so logic
# between a port and a register here gets the other 70 percent.
set_input_delay -max [expr {0.3 * $core_period}] -clock clk_core [get_ports $core_inputs]
set_input_delay -min 50 -clock clk_core [get_ports $core_inputs]
set_output_delay -max [expr {0.3 * $core_period}] -clock clk_core [get_ports $core_outputs]
set_output_delay -min 0 -clock clk_core [get_ports $core_outputs]

# Sample-domain ports
set_input_delay -max [expr {0.4 * $smp_period}] -clock clk_smp [get_ports $smp_inputs]
set_input_delay -min 500 -clock clk_smp [get_ports $smp_inputs]
set_output_delay -max [expr {0.4 * $smp_period}] -clock clk_smp [get_ports $smp_outputs]
set_output_delay -min 0 -clock clk_smp [get_ports $smp_outputs]

# The measurement epoch is asynchronous and enters through a synchronizer, so
# its delays only describe the pin and no path from it is timed.
set_false_path -from [get_ports meas_epoch]

# times in ps

create_clock -name clk_core -period 2560 [get_ports clk_core]
create_clock -name clk_host -period 10000 [get_ports clk_host]

# Port delays are given against virtual copies of the two clocks, which stand for the registers of
# the neighbouring blocks. On the chip those registers hang on the same balanced trees, so the
# layout gives the virtual clocks the arrival of this block's own tree at its registers.
create_clock -name clk_core_port -period 2560
create_clock -name clk_host_port -period 10000
set core_clocks [get_clocks {clk_core clk_core_port}]
set host_clocks [get_clocks {clk_host clk_host_port}]

# Clock crossings. The clocks are asynchronous, and every path between them ends in a
# synchronizer, in a Gray-coded pointer of a crossing fifo or, from the fifo storage, in a register
# read only once the pointer behind the data has crossed. Each is held to one period of clk_core,
# without clock latency, so that pointer bits and fifo data skew by less than a receiving edge.
# Hold and removal, which no common edge defines between the two clocks, are the only checks cut.
set_max_delay -ignore_clock_latency -from $host_clocks -to $core_clocks 2560
set_max_delay -ignore_clock_latency -from $core_clocks -to $host_clocks 2560
set_false_path -hold -from $host_clocks -to $core_clocks
set_false_path -hold -from $core_clocks -to $host_clocks

# host port
set host_inputs [get_ports {s_axi_awvalid s_axi_awaddr* s_axi_awprot* s_axi_wvalid s_axi_wdata*
                            s_axi_wstrb* s_axi_bready s_axi_arvalid s_axi_araddr* s_axi_arprot*
                            s_axi_rready}]
set host_outputs [get_ports {s_axi_awready s_axi_wready s_axi_bvalid s_axi_bresp* s_axi_arready
                             s_axi_rvalid s_axi_rdata* s_axi_rresp* irq}]
set_input_delay -clock clk_host_port -max 3000 $host_inputs
set_input_delay -clock clk_host_port -min 300 $host_inputs
set_output_delay -clock clk_host_port -max 3000 $host_outputs
set_output_delay -clock clk_host_port -min 0 $host_outputs

# 25gmii and pps out
set core_outputs [get_ports {gmii_txd* gmii_txc* pps_out}]
set_output_delay -clock clk_core_port -max 640 $core_outputs
set_output_delay -clock clk_core_port -min 0 $core_outputs

# 25gmii receive
set core_inputs [get_ports {gmii_rxd* gmii_rxc*}]
set_input_delay -clock clk_core_port -max 640 $core_inputs
set_input_delay -clock clk_core_port -min 100 $core_inputs

# axi4 read master, in the core domain
set memory_outputs [get_ports {m_axi_arvalid m_axi_araddr* m_axi_arid* m_axi_arlen* m_axi_arsize*
                               m_axi_arburst* m_axi_arcache* m_axi_arprot* m_axi_arqos*
                               m_axi_rready}]
set memory_inputs [get_ports {m_axi_arready m_axi_rvalid m_axi_rdata* m_axi_rid* m_axi_rresp*
                              m_axi_rlast}]
set_output_delay -clock clk_core_port -max 640 $memory_outputs
set_output_delay -clock clk_core_port -min 0 $memory_outputs
set_input_delay -clock clk_core_port -max 640 $memory_inputs
set_input_delay -clock clk_core_port -min 100 $memory_inputs

# Resets and pps_in are asynchronous and reach only synchronizers. Their delays are given so that
# every port is constrained, and the paths are cut because no clock edge launches them.
set_input_delay -clock clk_core_port -max 640 [get_ports {rst_core_n pps_in}]
set_input_delay -clock clk_core_port -min 100 [get_ports {rst_core_n pps_in}]
set_input_delay -clock clk_host_port -max 3000 [get_ports rst_host_n]
set_input_delay -clock clk_host_port -min 300 [get_ports rst_host_n]
set_false_path -from [get_ports {rst_core_n rst_host_n pps_in}]

set_load 2.0 [all_outputs]

-f rtl/stg_common.f
rtl/rx/stg_rx_pkg.sv
rtl/rx/stg_rx_port_pkg.sv
rtl/rx/stg_rx_port_frame.sv
rtl/rx/stg_rx_port_data.sv
rtl/rx/stg_rx_sig_diff.sv
rtl/rx/stg_rx_sig.sv
rtl/rx/stg_rx_port.sv
dv/unit/rx_port/tb.sv

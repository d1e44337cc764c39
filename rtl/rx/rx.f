rtl/rx/stg_rx_pkg.sv
rtl/rx/stg_rx_port.sv
rtl/rx/stg_rx_stream.sv
rtl/rx/stg_rx.sv

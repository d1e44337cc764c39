rtl/rx/stg_rx_pkg.sv
rtl/rx/stg_rx_port_pkg.sv
rtl/rx/stg_rx_port_frame.sv
rtl/rx/stg_rx_port_data.sv
rtl/rx/stg_rx_sig_diff.sv
rtl/rx/stg_rx_sig.sv
rtl/rx/stg_rx_port.sv
rtl/rx/stg_rx_row_update.sv
rtl/rx/stg_rx_stream_bank.sv
rtl/rx/stg_rx_stream.sv
rtl/rx/stg_rx.sv

rtl/host/stg_host_axi.sv
rtl/host/stg_host_core.sv
rtl/host/stg_host.sv

rtl/mac/stg_mac.sv

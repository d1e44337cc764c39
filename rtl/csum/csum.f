rtl/csum/stg_csum.sv

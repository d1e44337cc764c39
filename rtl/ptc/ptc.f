rtl/ptc/stg_ptc.sv

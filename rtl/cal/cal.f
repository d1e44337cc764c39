rtl/cal/stg_cal_pkg.sv
rtl/cal/stg_cal_anchor.sv
rtl/cal/stg_cal_regs.sv
rtl/cal/stg_cal_bank.sv
rtl/cal/stg_cal_swap.sv
rtl/cal/stg_cal_walk.sv
rtl/cal/stg_cal_engine.sv
rtl/cal/stg_cal.sv

rtl/cal/stg_cal_anchor.sv
rtl/cal/stg_cal_regs.sv
rtl/cal/stg_cal_engine.sv
rtl/cal/stg_cal.sv

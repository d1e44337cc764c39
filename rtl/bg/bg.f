rtl/bg/stg_bg_admit.sv
rtl/bg/stg_bg_engine.sv
rtl/bg/stg_bg.sv

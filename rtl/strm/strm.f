rtl/strm/stg_strm_pkg.sv
rtl/strm/stg_prbs_jump_table.sv
rtl/strm/stg_strm_rand.sv
rtl/strm/stg_strm_jump.sv
rtl/strm/stg_strm_next.sv
rtl/strm/stg_strm_regs.sv
rtl/strm/stg_strm_req.sv
rtl/strm/stg_strm_mark.sv
rtl/strm/stg_strm_draw.sv
rtl/strm/stg_strm_out.sv
rtl/strm/stg_strm_job.sv
rtl/strm/stg_strm.sv

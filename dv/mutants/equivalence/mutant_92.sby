# The job stage's mutant runs on free inputs, resets included at any step after the first, beside
# the register as the original resets it, and the proof compares the two where rewind_pending
# reads them.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS stg_pkg.sv stg_regmap_pkg.sv stg_fifo.sv stg_ram_sp.sv stg_strm_pkg.sv stg_prbs_jump_table.sv stg_strm_rand.sv stg_strm_jump.sv stg_strm_next.sv stg_strm_mark.sv stg_strm_draw.sv stg_strm_out.sv mutant.sv miter_strm_job.sv --top miter_strm_job --unroll-limit 100000
prep -top miter_strm_job

[files]
rtl/stg_pkg.sv
rtl/stg_regmap_pkg.sv
rtl/lib/stg_fifo.sv
rtl/lib/stg_ram_sp.sv
rtl/strm/stg_strm_pkg.sv
rtl/strm/stg_prbs_jump_table.sv
rtl/strm/stg_strm_rand.sv
rtl/strm/stg_strm_jump.sv
rtl/strm/stg_strm_next.sv
rtl/strm/stg_strm_mark.sv
rtl/strm/stg_strm_draw.sv
rtl/strm/stg_strm_out.sv
build/mutants/equivalence/92/mutant.sv
dv/mutants/equivalence/miter_strm_job.sv

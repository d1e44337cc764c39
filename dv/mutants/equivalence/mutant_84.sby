# The miter runs the admission and its mutant side by side on the same free inputs, resets
# included at any step after the first, and compares every output while out of reset.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS stg_pkg.sv stg_bg_admit.sv mutant.sv miter_bg_admit.sv --top miter_bg_admit
prep -top miter_bg_admit

[files]
rtl/stg_pkg.sv
rtl/bg/stg_bg_admit.sv
build/mutants/equivalence/84/mutant.sv
dv/mutants/equivalence/miter_bg_admit.sv

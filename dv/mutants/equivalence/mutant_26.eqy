[gold]
read_slang -DSYNTHESIS rtl/stg_pkg.sv rtl/stg_regmap_pkg.sv rtl/strm/stg_strm_pkg.sv dv/mutants/equivalence/site_steps_mod.sv --top site_steps_mod
prep -top site_steps_mod

[gate]
read_slang -DSYNTHESIS rtl/stg_pkg.sv rtl/stg_regmap_pkg.sv build/mutants/equivalence/26/rtl/strm/stg_strm_pkg.sv dv/mutants/equivalence/site_steps_mod.sv --top site_steps_mod
prep -top site_steps_mod

[strategy sat]
use sat
depth 1

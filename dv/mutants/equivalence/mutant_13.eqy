[gold]
read_slang -DSYNTHESIS rtl/stg_pkg.sv rtl/stg_regmap_pkg.sv rtl/host/stg_host_core.sv --top stg_host_core
prep -top stg_host_core

[gate]
read_slang -DSYNTHESIS rtl/stg_pkg.sv rtl/stg_regmap_pkg.sv build/mutants/equivalence/13/rtl/host/stg_host_core.sv --top stg_host_core
prep -top stg_host_core

[strategy sat]
use sat
depth 5

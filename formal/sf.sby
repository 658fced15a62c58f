[tasks]
prove

[options]
mode prove
depth 2
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top rwz_sf_env rwz_cfg_formal_pkg.sv rwz_pkg.sv rwz_sf_pkg.sv rwz_sf_sharer_count.sv rwz_sf_replace.sv rwz_sf_lookup.sv rwz_sf_env.sv
prep -top rwz_sf_env

[files]
../rtl/pkg/rwz_cfg_formal_pkg.sv
../rtl/pkg/rwz_pkg.sv
../rtl/sf/rwz_sf_pkg.sv
../rtl/sf/rwz_sf_sharer_count.sv
../rtl/sf/rwz_sf_replace.sv
../rtl/sf/rwz_sf_lookup.sv
rwz_sf_env.sv

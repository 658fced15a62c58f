[tasks]
prove

[options]
mode prove
depth 2
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top rwz_llc_decide_env rwz_cfg_formal_pkg.sv rwz_pkg.sv rwz_llc_replace.sv rwz_llc_plru_touch.sv rwz_llc_decide.sv rwz_llc_decide_env.sv
prep -top rwz_llc_decide_env

[files]
../rtl/pkg/rwz_cfg_formal_pkg.sv
../rtl/pkg/rwz_pkg.sv
../rtl/llc/rwz_llc_replace.sv
../rtl/llc/rwz_llc_plru_touch.sv
../rtl/llc/rwz_llc_decide.sv
rwz_llc_decide_env.sv

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
multiclock off

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top rwz_snp_env rwz_cfg_formal_pkg.sv rwz_pkg.sv rwz_rr_arb.sv rwz_group_rr_arb.sv rwz_shift_queue.sv rwz_snp_send.sv rwz_snp_eng.sv rwz_snp_env.sv rwz_snp_prop.sv rwz_snp_prop_bind.sv
prep -top rwz_snp_env

[files]
../rtl/pkg/rwz_cfg_formal_pkg.sv
../rtl/pkg/rwz_pkg.sv
../rtl/lib/rwz_rr_arb.sv
../rtl/lib/rwz_group_rr_arb.sv
../rtl/lib/rwz_shift_queue.sv
../rtl/snp/rwz_snp_send.sv
../rtl/snp/rwz_snp_eng.sv
rwz_snp_env.sv
rwz_snp_prop.sv
rwz_snp_prop_bind.sv

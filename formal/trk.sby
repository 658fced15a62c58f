[tasks]
safety safe
safety_bmc safe
quiesce

[options]
safety: mode prove
safety_bmc: mode bmc
safety_bmc: depth 14
quiesce: mode bmc
quiesce: depth 200
quiesce: timeout 300
multiclock off

[engines]
safety: abc pdr
safety_bmc: abc bmc3
quiesce: abc bmc3

[script]
safe: read_slang --top rwz_trk_env -G CLOSE=0 rwz_cfg_formal_pkg.sv rwz_pkg.sv rwz_rr_arb.sv rwz_trk_age.sv rwz_trk_oldest.sv rwz_trk_bi.sv rwz_trk_cam.sv rwz_trk_search.sv rwz_trk_free.sv rwz_trk_offer.sv rwz_trk_replay.sv rwz_trk_status.sv rwz_trk_sweep_bi.sv rwz_trk.sv rwz_trk_env.sv rwz_trk_prop.sv rwz_trk_prop_bind.sv
quiesce: read_slang --top rwz_trk_env -G CLOSE=1 -G BOUND=160 -G DELAY=2 rwz_cfg_formal_pkg.sv rwz_pkg.sv rwz_rr_arb.sv rwz_trk_age.sv rwz_trk_oldest.sv rwz_trk_bi.sv rwz_trk_cam.sv rwz_trk_search.sv rwz_trk_free.sv rwz_trk_offer.sv rwz_trk_replay.sv rwz_trk_status.sv rwz_trk_sweep_bi.sv rwz_trk.sv rwz_trk_env.sv rwz_trk_prop.sv rwz_trk_prop_bind.sv
prep -top rwz_trk_env

[files]
../rtl/pkg/rwz_cfg_formal_pkg.sv
../rtl/pkg/rwz_pkg.sv
../rtl/lib/rwz_rr_arb.sv
../rtl/trk/rwz_trk_age.sv
../rtl/trk/rwz_trk_oldest.sv
../rtl/trk/rwz_trk_bi.sv
../rtl/trk/rwz_trk_cam.sv
../rtl/trk/rwz_trk_search.sv
../rtl/trk/rwz_trk_free.sv
../rtl/trk/rwz_trk_offer.sv
../rtl/trk/rwz_trk_replay.sv
../rtl/trk/rwz_trk_status.sv
../rtl/trk/rwz_trk_sweep_bi.sv
../rtl/trk/rwz_trk.sv
rwz_trk_env.sv
rwz_trk_prop.sv
rwz_trk_prop_bind.sv

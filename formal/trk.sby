[tasks]
safety
safety_bmc
quiesce_inv progress
quiesce progress
quiesce_inv_d2 progress_d2
quiesce_d2 progress_d2

[options]
safety: mode prove
safety: depth 3
safety_bmc: mode bmc
safety_bmc: depth 14
quiesce_inv: mode prove
quiesce_inv: depth 3
quiesce: mode prove
quiesce: depth 44
quiesce: timeout 2700
quiesce_inv_d2: mode prove
quiesce_inv_d2: depth 6
quiesce_d2: mode prove
quiesce_d2: depth 68
quiesce_d2: timeout 2700
multiclock off

[engines]
safety: smtbmc yices
safety_bmc: abc bmc3
quiesce_inv: smtbmc yices
quiesce: smtbmc bitwuzla
quiesce_inv_d2: smtbmc yices
quiesce_d2: smtbmc bitwuzla

[script]
safety: read_slang --top rwz_trk_env -G CLOSE=0 rwz_cfg_trk_pkg.sv rwz_pkg.sv rwz_rr_arb.sv rwz_trk_age.sv rwz_trk_oldest.sv rwz_trk_bi.sv rwz_trk_cam.sv rwz_trk_search.sv rwz_trk_free.sv rwz_trk_offer.sv rwz_trk_replay.sv rwz_trk_status.sv rwz_trk_sweep_bi.sv rwz_trk_pins.sv rwz_trk_llc.sv rwz_trk.sv rwz_trk_env.sv rwz_trk_prop.sv rwz_trk_prop_bind.sv
safety_bmc: read_slang --top rwz_trk_env -G CLOSE=0 rwz_cfg_formal_pkg.sv rwz_pkg.sv rwz_rr_arb.sv rwz_trk_age.sv rwz_trk_oldest.sv rwz_trk_bi.sv rwz_trk_cam.sv rwz_trk_search.sv rwz_trk_free.sv rwz_trk_offer.sv rwz_trk_replay.sv rwz_trk_status.sv rwz_trk_sweep_bi.sv rwz_trk_pins.sv rwz_trk_llc.sv rwz_trk.sv rwz_trk_env.sv rwz_trk_prop.sv rwz_trk_prop_bind.sv
progress: read_slang --top rwz_trk_env -G CLOSE=1 -G BOUND=40 -G DELAY=1 -G LINE_BITS=1 rwz_cfg_quiesce_pkg.sv rwz_pkg.sv rwz_rr_arb.sv rwz_trk_age.sv rwz_trk_oldest.sv rwz_trk_bi.sv rwz_trk_cam.sv rwz_trk_search.sv rwz_trk_free.sv rwz_trk_offer.sv rwz_trk_replay.sv rwz_trk_status.sv rwz_trk_sweep_bi.sv rwz_trk_pins.sv rwz_trk_llc.sv rwz_trk.sv rwz_trk_env.sv rwz_trk_prop.sv rwz_trk_prop_bind.sv
progress_d2: read_slang --top rwz_trk_env -G CLOSE=1 -G BOUND=64 -G DELAY=2 -G LINE_BITS=1 rwz_cfg_quiesce_pkg.sv rwz_pkg.sv rwz_rr_arb.sv rwz_trk_age.sv rwz_trk_oldest.sv rwz_trk_bi.sv rwz_trk_cam.sv rwz_trk_search.sv rwz_trk_free.sv rwz_trk_offer.sv rwz_trk_replay.sv rwz_trk_status.sv rwz_trk_sweep_bi.sv rwz_trk_pins.sv rwz_trk_llc.sv rwz_trk.sv rwz_trk_env.sv rwz_trk_prop.sv rwz_trk_prop_bind.sv
prep -top rwz_trk_env
safety_bmc: chformal -remove rwz_trk_env/u_trk.u_prop.p_age* rwz_trk_env/u_trk.u_prop.p_go_entry rwz_trk_env/u_trk.u_prop.p_offer_* rwz_trk_env/u_trk.u_prop.p_taken_* rwz_trk_env/u_trk.u_prop.p_answered_taken rwz_trk_env/u_trk.u_prop.p_pending_unanswered rwz_trk_env/u_trk.u_prop.p_free_pending* rwz_trk_env/u_trk.u_prop.p_snoop_busy rwz_trk_env/u_trk.u_prop.p_read_*
safety_bmc: chformal -remove rwz_trk_env/p_*_out_entry rwz_trk_env/p_no_sweep_bi rwz_trk_env/p_pipe_entries rwz_trk_env/p_search_follows rwz_trk_env/p_bi_one_per_line
quiesce_inv: chformal -remove rwz_trk_env/p_quiesce
quiesce: chformal -assert2assume
quiesce: chformal -assume2assert rwz_trk_env/p_quiesce
quiesce_inv_d2: chformal -remove rwz_trk_env/p_quiesce
quiesce_d2: chformal -assert2assume
quiesce_d2: chformal -assume2assert rwz_trk_env/p_quiesce

[files]
../rtl/pkg/rwz_cfg_formal_pkg.sv
rwz_cfg_trk_pkg.sv
rwz_cfg_quiesce_pkg.sv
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
../rtl/trk/rwz_trk_pins.sv
../rtl/trk/rwz_trk_llc.sv
../rtl/trk/rwz_trk.sv
rwz_trk_env.sv
rwz_trk_prop.sv
rwz_trk_prop_bind.sv

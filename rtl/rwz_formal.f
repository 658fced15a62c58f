pkg/rwz_cfg_formal_pkg.sv
pkg/rwz_pkg.sv
lib/rwz_reset_sync.sv
lib/rwz_fifo.sv
lib/rwz_rr_arb.sv
lib/rwz_ram_1r1w.sv
ingress/rwz_decode.sv
ingress/rwz_ingress.sv
sf/rwz_sf_pipe.sv
trk/rwz_trk.sv
snp/rwz_snp_eng.sv
mem/rwz_mem_master.sv
rsp/rwz_rsp_router.sv
sweep/rwz_sweep.sv
top/rwz_bank.sv
top/rwz_top.sv

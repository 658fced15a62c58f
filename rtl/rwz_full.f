pkg/rwz_cfg_full_pkg.sv
pkg/rwz_pkg.sv
byp/rwz_byp_pkg.sv
sf/rwz_sf_pkg.sv
lib/rwz_reset_sync.sv
lib/rwz_fifo.sv
lib/rwz_rr_arb.sv
lib/rwz_group_rr_arb.sv
lib/rwz_ram_1r1w.sv
lib/rwz_ram_1p.sv
lib/rwz_shift_queue.sv
lib/rwz_secded_enc.sv
lib/rwz_secded_dec.sv
ingress/rwz_decode.sv
regs/rwz_regs_err_log.sv
regs/rwz_regs_llc.sv
regs/rwz_regs.sv
ingress/rwz_ing_req_queue.sv
ingress/rwz_ing_req_arb.sv
ingress/rwz_ing_hold_arb.sv
ingress/rwz_ing_rel_stage.sv
ingress/rwz_ing_srsp_stage.sv
ingress/rwz_ingress.sv
sf/rwz_sf_sharer_count.sv
sf/rwz_sf_replace.sv
sf/rwz_sf_lookup.sv
sf/rwz_sf_tag_array.sv
sf/rwz_sf_plru_array.sv
sf/rwz_sf_second_lookup.sv
sf/rwz_sf_err_capture.sv
sf/rwz_sf_lane.sv
sf/rwz_sf_stage_a.sv
sf/rwz_sf_pipe.sv
llc/rwz_llc_tag_array.sv
llc/rwz_llc_replace.sv
llc/rwz_llc_plru_touch.sv
llc/rwz_llc_decide.sv
trk/rwz_trk_age.sv
trk/rwz_trk_oldest.sv
trk/rwz_trk_bi.sv
trk/rwz_trk_cam.sv
trk/rwz_trk_search.sv
trk/rwz_trk_free.sv
trk/rwz_trk_offer.sv
trk/rwz_trk_replay.sv
trk/rwz_trk_status.sv
trk/rwz_trk_sweep_bi.sv
trk/rwz_trk_pins.sv
trk/rwz_trk_llc.sv
trk/rwz_trk.sv
snp/rwz_snp_send.sv
snp/rwz_snp_eng.sv
mem/rwz_mem_rd_queue.sv
mem/rwz_mem_line_buf.sv
mem/rwz_mem_wb_reserve.sv
mem/rwz_mem_wb_order.sv
mem/rwz_mem_wb_data.sv
mem/rwz_mem_wb_buf.sv
mem/rwz_mem_master.sv
llc/rwz_llc_line_enc.sv
llc/rwz_llc_line_dec.sv
llc/rwz_llc_data_queue.sv
llc/rwz_llc_data_fill.sv
llc/rwz_llc_data_arb.sv
llc/rwz_llc_data_lane.sv
llc/rwz_llc_data.sv
rsp/rwz_rsp_relcomp_queue.sv
rsp/rwz_rsp_core_port.sv
rsp/rwz_rsp_router.sv
byp/rwz_byp_split.sv
byp/rwz_byp_decode.sv
byp/rwz_byp_win_busy.sv
byp/rwz_byp_wr.sv
byp/rwz_byp_rd.sv
byp/rwz_byp.sv
sweep/rwz_sweep_cursor.sv
sweep/rwz_sweep.sv
rcfg/rwz_rcfg_domains.sv
rcfg/rwz_rcfg.sv
top/rwz_bank.sv
top/rwz_top.sv

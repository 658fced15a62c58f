chk/rwz_decode_chk.sv
chk/rwz_ingress_chk.sv
chk/rwz_mem_master_chk.sv
chk/rwz_rsp_router_chk.sv
chk/rwz_sf_pipe_chk.sv
chk/rwz_llc_tag_chk.sv
chk/rwz_snp_eng_chk.sv
chk/rwz_sweep_chk.sv
chk/rwz_sweep_cursor_chk.sv
chk/rwz_sweep_lag_chk.sv
chk/rwz_rcfg_chk.sv
chk/rwz_trk_chk.sv
chk/rwz_regs_chk.sv
chk/rwz_regs_llc_chk.sv
chk/rwz_byp_chk.sv
chk/rwz_cover_bank.sv
chk/rwz_cover_top.sv
chk/rwz_cover_llc.sv
chk/rwz_quiesce_chk.sv
chk/rwz_trk_prop_chk.sv
chk/rwz_snp_prop_chk.sv
chk/rwz_sf_prop_chk.sv
chk/rwz_ram_1p_chk.sv
chk/rwz_llc_data_chk.sv
chk/rwz_llc_decide_chk.sv
chk/rwz_sf_pipe_llc_chk.sv
chk/rwz_decode_bind.sv
chk/rwz_ingress_bind.sv
chk/rwz_mem_master_bind.sv
chk/rwz_rsp_router_bind.sv
chk/rwz_sf_pipe_bind.sv
chk/rwz_llc_tag_bind.sv
chk/rwz_snp_eng_bind.sv
chk/rwz_sweep_bind.sv
chk/rwz_trk_bind.sv
chk/rwz_regs_bind.sv
chk/rwz_byp_bind.sv
chk/rwz_rcfg_bind.sv
chk/rwz_cover_bank_bind.sv
chk/rwz_cover_top_bind.sv
chk/rwz_cover_llc_bind.sv
chk/rwz_quiesce_bind.sv
chk/rwz_trk_prop_bind.sv
chk/rwz_snp_prop_bind.sv
chk/rwz_sf_prop_bind.sv
chk/rwz_ram_1p_bind.sv
chk/rwz_llc_data_bind.sv
chk/rwz_llc_decide_bind.sv
chk/rwz_sf_pipe_llc_bind.sv

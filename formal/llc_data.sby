[tasks]
lane lane_files
lane_cover lane_files
places places_files
places_cover places_files

[options]
lane: mode prove
lane: depth 3
lane_cover: mode cover
lane_cover: depth 16
places: mode prove
places_cover: mode cover
places_cover: depth 16
multiclock off

[engines]
lane: smtbmc yices
lane_cover: smtbmc yices
places: abc pdr
places_cover: smtbmc yices

[script]
lane_files: read_slang --top rwz_llc_data_lane_env rwz_cfg_llc_data_pkg.sv rwz_pkg.sv rwz_ram_1p.sv rwz_ram_1r1w.sv rwz_secded_enc.sv rwz_secded_dec.sv fakeram7_256x256.sv fakeram7_256x32.sv rwz_llc_line_enc.sv rwz_llc_line_dec.sv rwz_llc_data_queue.sv rwz_llc_data_lane.sv rwz_llc_data_lane_env.sv rwz_llc_data_lane_prop.sv rwz_llc_data_lane_prop_bind.sv
lane_files: prep -top rwz_llc_data_lane_env
places_files: read_slang --top rwz_llc_data_env rwz_cfg_llc_data_pkg.sv rwz_pkg.sv rwz_ram_1p.sv rwz_ram_1r1w.sv rwz_secded_enc.sv rwz_secded_dec.sv fakeram7_256x256.sv fakeram7_256x32.sv rwz_llc_line_enc.sv rwz_llc_line_dec.sv rwz_llc_data_queue.sv rwz_llc_data_fill.sv rwz_llc_data_arb.sv rwz_llc_data_lane.sv rwz_llc_data.sv rwz_llc_data_env.sv rwz_llc_data_prop.sv rwz_llc_data_prop_bind.sv
places_files: prep -top rwz_llc_data_env
places_files: cutpoint w:u_data.fill_free_valid w:u_data.fill_rd_slot
cutpoint w:*u_lane.u_data_ram.rd_data w:*u_lane.u_check_ram.rd_data w:*u_lane.u_dec.corrected w:*u_lane.u_dec.uncorrectable
opt_clean

[files]
rwz_cfg_llc_data_pkg.sv
../rtl/pkg/rwz_pkg.sv
../rtl/lib/rwz_ram_1p.sv
../rtl/lib/rwz_ram_1r1w.sv
../rtl/lib/rwz_secded_enc.sv
../rtl/lib/rwz_secded_dec.sv
../rtl/models/fakeram7_256x256.sv
../rtl/models/fakeram7_256x32.sv
../rtl/llc/rwz_llc_line_enc.sv
../rtl/llc/rwz_llc_line_dec.sv
../rtl/llc/rwz_llc_data_queue.sv
../rtl/llc/rwz_llc_data_fill.sv
../rtl/llc/rwz_llc_data_arb.sv
../rtl/llc/rwz_llc_data_lane.sv
../rtl/llc/rwz_llc_data.sv
rwz_llc_data_env.sv
rwz_llc_data_prop.sv
rwz_llc_data_lane_prop.sv
rwz_llc_data_prop_bind.sv
rwz_llc_data_lane_env.sv
rwz_llc_data_lane_prop_bind.sv

[tasks]
wide group_wide
narrow group_narrow
triple group_triple
wide_cover group_wide cover
narrow_cover group_narrow cover
triple_cover group_triple cover

[options]
~cover: mode bmc
cover: mode cover
group_wide: depth 5
group_narrow: depth 6
group_triple: depth 6

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
group_wide: read_slang -D FORMAL -D FORMAL_WIDE -G HEAD_SLOTS=6 --top fv_filter_safe spk_pkg.sv spk_rat_ckpt.sv spk_rat.sv spk_freelist_file.sv spk_freelist.sv spk_share.sv spk_live_ring.sv spk_ckpt_pick.sv spk_live_file.sv spk_live.sv spk_formal_reset.sv spk_formal_env.sv spk_formal_rename.sv fv_filter_safe.sv
group_narrow: read_slang -D FORMAL -D FORMAL_NARROW -G HEAD_SLOTS=2 --top fv_filter_safe spk_pkg.sv spk_rat_ckpt.sv spk_rat.sv spk_freelist_file.sv spk_freelist.sv spk_share.sv spk_live_ring.sv spk_ckpt_pick.sv spk_live_file.sv spk_live.sv spk_formal_reset.sv spk_formal_env.sv spk_formal_rename.sv fv_filter_safe.sv
group_triple: read_slang -D FORMAL -D FORMAL_TRIPLE -G HEAD_SLOTS=3 --top fv_filter_safe spk_pkg.sv spk_rat_ckpt.sv spk_rat.sv spk_freelist_file.sv spk_freelist.sv spk_share.sv spk_live_ring.sv spk_ckpt_pick.sv spk_live_file.sv spk_live.sv spk_formal_reset.sv spk_formal_env.sv spk_formal_rename.sv fv_filter_safe.sv
prep -top fv_filter_safe

[files]
../../rtl/spk_pkg.sv
../../rtl/spk_rat_ckpt.sv
../../rtl/spk_rat.sv
../../rtl/spk_freelist_file.sv
../../rtl/spk_freelist.sv
../../rtl/spk_share.sv
../../rtl/spk_live_ring.sv
../../rtl/spk_ckpt_pick.sv
../../rtl/spk_live_file.sv
../../rtl/spk_live.sv
spk_formal_reset.sv
spk_formal_env.sv
spk_formal_rename.sv
fv_filter_safe.sv

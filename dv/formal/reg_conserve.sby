[tasks]
wide group_wide
narrow group_narrow
triple group_triple
wide_cover group_wide cover
narrow_cover group_narrow cover
triple_cover group_triple cover
deep_cover group_deep cover

[options]
~cover: mode bmc
cover: mode cover
wide: depth 4
wide_cover: depth 5
group_narrow: depth 6
triple: depth 5
triple_cover: depth 6
group_deep: depth 8

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
group_wide: read_slang -D FORMAL -D FORMAL_WIDE -G HEAD_SLOTS=6 --top fv_reg_conserve spk_pkg.sv spk_rat_ckpt.sv spk_rat.sv spk_freelist_file.sv spk_freelist.sv spk_share.sv spk_live_ring.sv spk_ckpt_pick.sv spk_formal_reset.sv spk_formal_env.sv spk_formal_rename.sv fv_reg_conserve.sv
group_narrow: read_slang -D FORMAL -D FORMAL_NARROW -G HEAD_SLOTS=2 --top fv_reg_conserve spk_pkg.sv spk_rat_ckpt.sv spk_rat.sv spk_freelist_file.sv spk_freelist.sv spk_share.sv spk_live_ring.sv spk_ckpt_pick.sv spk_formal_reset.sv spk_formal_env.sv spk_formal_rename.sv fv_reg_conserve.sv
group_triple: read_slang -D FORMAL -D FORMAL_TRIPLE -G HEAD_SLOTS=3 --top fv_reg_conserve spk_pkg.sv spk_rat_ckpt.sv spk_rat.sv spk_freelist_file.sv spk_freelist.sv spk_share.sv spk_live_ring.sv spk_ckpt_pick.sv spk_formal_reset.sv spk_formal_env.sv spk_formal_rename.sv fv_reg_conserve.sv
group_deep: read_slang -D FORMAL -D FORMAL_DEEP -G HEAD_SLOTS=3 --top fv_reg_conserve spk_pkg.sv spk_rat_ckpt.sv spk_rat.sv spk_freelist_file.sv spk_freelist.sv spk_share.sv spk_live_ring.sv spk_ckpt_pick.sv spk_formal_reset.sv spk_formal_env.sv spk_formal_rename.sv fv_reg_conserve.sv
prep -top fv_reg_conserve

[files]
../../rtl/spk_pkg.sv
../../rtl/spk_rat_ckpt.sv
../../rtl/spk_rat.sv
../../rtl/spk_freelist_file.sv
../../rtl/spk_freelist.sv
../../rtl/spk_share.sv
../../rtl/spk_live_ring.sv
../../rtl/spk_ckpt_pick.sv
spk_formal_reset.sv
spk_formal_env.sv
spk_formal_rename.sv
fv_reg_conserve.sv

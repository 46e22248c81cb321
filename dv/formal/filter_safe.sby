[tasks]
wide
narrow
single

[options]
mode bmc
wide: depth 4
narrow: depth 5
single: depth 6

[engines]
smtbmc yices

[script]
wide: read_slang -D FORMAL -G HEAD_SLOTS=6 --top fv_filter_safe spk_pkg.sv spk_rat_ckpt.sv spk_rat.sv spk_freelist_file.sv spk_freelist.sv spk_live_ring.sv spk_ckpt_pick.sv spk_live_file.sv spk_live.sv spk_formal_env.sv fv_filter_safe.sv
narrow: read_slang -D FORMAL -G HEAD_SLOTS=2 --top fv_filter_safe spk_pkg.sv spk_rat_ckpt.sv spk_rat.sv spk_freelist_file.sv spk_freelist.sv spk_live_ring.sv spk_ckpt_pick.sv spk_live_file.sv spk_live.sv spk_formal_env.sv fv_filter_safe.sv
single: read_slang -D FORMAL -G HEAD_SLOTS=1 --top fv_filter_safe spk_pkg.sv spk_rat_ckpt.sv spk_rat.sv spk_freelist_file.sv spk_freelist.sv spk_live_ring.sv spk_ckpt_pick.sv spk_live_file.sv spk_live.sv spk_formal_env.sv fv_filter_safe.sv
prep -top fv_filter_safe

[files]
../../rtl/spk_pkg.sv
../../rtl/spk_rat_ckpt.sv
../../rtl/spk_rat.sv
../../rtl/spk_freelist_file.sv
../../rtl/spk_freelist.sv
../../rtl/spk_live_ring.sv
../../rtl/spk_ckpt_pick.sv
../../rtl/spk_live_file.sv
../../rtl/spk_live.sv
spk_formal_env.sv
fv_filter_safe.sv

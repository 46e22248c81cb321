rtl/spk_pkg.sv
rtl/spk_live_ring.sv
rtl/spk_ckpt_pick.sv
rtl/spk_freelist_file.sv
rtl/spk_freelist.sv
rtl/check/spk_freelist_chk.sv
dv/unit/spk_freelist/tb_spk_freelist.sv

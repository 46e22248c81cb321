rtl/spk_pkg.sv
rtl/spk_live_ring.sv
rtl/spk_ckpt_pick.sv
rtl/spk_live_file.sv
rtl/spk_live.sv
rtl/check/spk_live_chk.sv
dv/unit/spk_live/tb_spk_live.sv

rtl/spk_pkg.sv
rtl/spk_share.sv
rtl/check/spk_share_chk.sv
dv/unit/spk_share/tb_spk_share.sv

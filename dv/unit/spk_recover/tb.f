rtl/spk_pkg.sv
rtl/spk_recover.sv
rtl/check/spk_recover_chk.sv
dv/unit/spk_recover/tb_spk_recover.sv

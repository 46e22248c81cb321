rtl/spk_pkg.sv
rtl/spk_iq.sv
rtl/spk_bypass.sv
rtl/check/spk_iq_chk.sv
rtl/check/spk_bypass_chk.sv
dv/unit/spk_iq/tb_spk_iq.sv

rtl/spk_pkg.sv
rtl/spk_arb.sv
rtl/spk_ram_2r2w.sv
rtl/spk_prf_bank.sv
rtl/spk_prf_room.sv
rtl/spk_prf.sv
rtl/spk_bypass.sv
rtl/check/spk_arb_chk.sv
rtl/check/spk_bypass_chk.sv
rtl/check/spk_prf_bank_chk.sv
rtl/check/spk_prf_room_chk.sv
dv/unit/spk_arb/tb_spk_arb.sv

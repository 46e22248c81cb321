rtl/spk_pkg.sv
rtl/spk_ram_2r2w.sv
rtl/spk_prf_bank.sv
rtl/spk_prf_room.sv
rtl/check/spk_prf_bank_chk.sv
rtl/check/spk_prf_room_chk.sv
rtl/check/spk_prf_bank_cover_chk.sv
dv/unit/spk_prf_bank/spk_prf_bank_harness.sv
dv/unit/spk_prf_bank/tb_spk_prf_bank.sv

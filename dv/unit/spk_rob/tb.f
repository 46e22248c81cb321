rtl/spk_pkg.sv
rtl/spk_rob.sv
rtl/check/spk_rob_chk.sv
dv/unit/spk_rob/spk_rob_model_pkg.sv
dv/unit/spk_rob/tb_spk_rob.sv

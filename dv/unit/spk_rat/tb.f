rtl/spk_pkg.sv
rtl/spk_rat_ckpt.sv
rtl/spk_rat.sv
rtl/spk_decode_queue.sv
rtl/check/spk_rat_chk.sv
rtl/check/spk_decode_queue_chk.sv
dv/unit/spk_rat/tb_rat_bench.sv
dv/unit/spk_rat/tb_dq_bench.sv
dv/unit/spk_rat/tb_spk_rat.sv

rtl/spk_pkg.sv
rtl/spk_decode_queue.sv
rtl/check/spk_decode_queue_chk.sv
dv/unit/spk_decode_queue/tb_spk_decode_queue.sv

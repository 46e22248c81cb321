rtl/spk_pkg.sv
rtl/spk_dispatch.sv
rtl/check/spk_dispatch_chk.sv
dv/unit/spk_dispatch/tb_spk_dispatch.sv

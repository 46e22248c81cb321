rtl/spk_pkg.sv
rtl/spk_rat_ckpt.sv
rtl/spk_rat.sv
rtl/spk_freelist_file.sv
rtl/spk_freelist.sv
rtl/spk_share.sv
rtl/spk_live_ring.sv
rtl/spk_ckpt_pick.sv
rtl/spk_live_file.sv
rtl/spk_live.sv
rtl/spk_arb.sv
dv/formal/spk_formal_reset.sv
dv/formal/spk_formal_env.sv
dv/formal/spk_formal_rename.sv
dv/formal/fv_reg_conserve.sv
dv/formal/fv_filter_safe.sv
dv/formal/fv_arb_order.sv
dv/formal/fv_fl_conserve.sv
dv/formal/fv_rob_age.sv
dv/formal/tb_formal.sv

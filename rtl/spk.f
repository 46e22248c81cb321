rtl/spk_pkg.sv
rtl/spk_decode_queue.sv
rtl/spk_rat_ckpt.sv
rtl/spk_rat.sv
rtl/spk_freelist_file.sv
rtl/spk_freelist.sv
rtl/spk_share.sv
rtl/spk_live_ring.sv
rtl/spk_ckpt_pick.sv
rtl/spk_live_file.sv
rtl/spk_live.sv
rtl/spk_ready_table.sv
rtl/spk_ready_snoop.sv
rtl/spk_ready.sv
rtl/spk_arb.sv
rtl/spk_ram_2r2w.sv
rtl/spk_prf_bank.sv
rtl/spk_prf_room.sv
rtl/spk_prf.sv
rtl/spk_dispatch.sv
rtl/spk_iq.sv
rtl/spk_bypass.sv
rtl/spk_rob.sv
rtl/spk_recover.sv
rtl/spk_perf.sv
rtl/spk_top.sv

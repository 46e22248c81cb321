# Spantik-PRF named paths of the whole block

# Each entry is a name, the pins or ports the path must pass in order (-from, -through
# or -to with a pin pattern, or -from_port with a port pattern), and the flop data pins
# that it may end at (* for any endpoint).
set named_paths {
  wake_select_loop {
    -through g_iq*/iq_wake_is*
    -through g_iq*/iq_all_wake_is*
  } g_iq*/*/D
  freelist_offer_rename {
    -through u_rat/fl_rat_*_rn1*
  } *
  share_free_decision {
    -through u_rob/rob_all_retire_rt*
  } u_share/*/D
  retire_take {
    -through u_rob/rob_all_retire_rt*
    -through u_rat/rat_fl_take_rn1*
  } *
  retire_limit_search {
    -from u_rob/*done_q*/CLK
  } u_rob/limit_dist_q*/D
  bound_lookup_restore {
    -through u_recover/rcv_rob_lookup_rs*
    -through u_rob/rob_rcv_slot_rs*
    -through u_recover/rcv_all_restore_rs*
  } g_iq*/*/D
  select_room {
    -through g_iq*/iq_prf_select_is*
  } u_prf_*/*/D
  cancel_kill {
    -from_port lsu_spk_cancel_ex*
  } u_bypass/*kill*/D
  history_compare {
    -through u_arb/byp_arb_hist_rn2*
  } u_arb/*/D
  history_mux {
    -through u_bypass/arb_byp_route_rr*
    -through u_bypass/byp_dsp_value_rr*
  } u_dispatch/*/D
}

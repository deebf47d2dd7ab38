// ============================================================================
// rtl.f  Synthesizable sources of the Farrow bank
// ============================================================================
+incdir+rtl/include
rtl/hce_csa.v
rtl/hce_farrow_delay.v
rtl/hce_farrow_window.v
rtl/hce_farrow_subfilter.v
rtl/hce_farrow_horner.v
rtl/hce_farrow_lane.v
rtl/hce_farrow_bank.v
// Two-input lane, synthesized and laid out alone
pnr/rtl/hce_pnr_farrow_lane.v

// ============================================================================
// units.f  Sources of the units laid out
// ============================================================================

-f rtl/hce_duplex.f
pnr/rtl/hce_pnr_tap_slice.v
pnr/rtl/hce_pnr_delay.v
pnr/rtl/hce_pnr_farrow_lane.v

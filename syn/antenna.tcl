# ANTENNA MARGIN
# Diodes are added with a 30 % ratio margin after global routing, unless
# MTF_ANTENNA_MARGIN sets another. Without it the router's own antenna check
# sent mtf_track_sel back to detailed routing round after round.
set antenna_margin 30
if { [info exists ::env(MTF_ANTENNA_MARGIN)] } {
  set antenna_margin $::env(MTF_ANTENNA_MARGIN)
}
repair_antennas -ratio_margin $antenna_margin -iterations 5
check_placement -verbose

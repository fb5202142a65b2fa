# ANTENNA MARGIN
# Diodes are added with a 30 % ratio margin after global routing. Without it
# the router's own antenna check sent mtf_track_sel back to detailed routing
# round after round.
repair_antennas -ratio_margin 30 -iterations 5
check_placement -verbose

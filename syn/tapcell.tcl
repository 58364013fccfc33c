# Tap and end cap cells as the ASAP7 platform places them (25 um apart, rows
# cut 2 um around each macro), and in addition no row shorter than 10.8 um,
# two pitches of the M5 power straps (5.4 um). A row in a channel between
# macros that is narrower than a strap pitch can lie between two strap pairs
# and then has no via to VDD or VSS: the context table's layout had a strip
# of rows 4 um wide whose cells the final report found without VSS
# (PSM-0069). No cell is placed where a row is removed.
tapcell \
  -distance 25 \
  -tapcell_master $::env(TAP_CELL_NAME) \
  -endcap_master $::env(TAP_CELL_NAME) \
  -halo_width_x $::env(MACRO_ROWS_HALO_X) \
  -halo_width_y $::env(MACRO_ROWS_HALO_Y) \
  -row_min_width 10.8

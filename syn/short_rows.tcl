# Row pieces that the platform's 2 um row cut leaves under 10.8 um, which
# syn/tapcell.tcl removes. Run as ODB=<2_2_floorplan_macro.odb> openroad
# -no_init -exit syn/short_rows.tcl
read_db $::env(ODB)
set block [ord::get_db_block]
cut_rows -halo_width_x 2 -halo_width_y 2

set short 0
foreach row [$block getRows] {
  set box [$row getBBox]
  if {([$box xMax] - [$box xMin]) / 1000.0 < 10.8} { incr short }
}
puts "short_rows: [llength [$block getRows]] rows, $short shorter than 10.8 um"

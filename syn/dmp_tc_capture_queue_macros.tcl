# Capture queue macro placement

# Place record tiles 0 and 1 below and tile 2 and the 16-bit tile above one
# logic band, every pin edge facing the band
set tiles "u_record_ram.u_tiles"
set wide_tile "$tiles.g_wide\\\[%d\\\].u_macro.g_1024x32.u_sram"
set narrow_tile "$tiles.g_16.u_macro.g_1024x16.u_sram"
set rows [list \
  [list [format $wide_tile 0] [format $wide_tile 1]] \
  [list [format $wide_tile 2] $narrow_tile]]
foreach row $rows y {41.58 1069.74} orientation {MX R0} {
  foreach macro $row x {40.32 745.92} {
    place_macro -macro_name $macro -location [list $x $y] -orientation $orientation
  }
}

# Event queue macro placement

# Place banks 0 and 1 below and banks 2 and 3 above one logic band, every pin edge facing the band
foreach row {{0 1} {2 3}} y {41.58 691.74} orientation {MX R0} {
  foreach bank $row x {{40.32 845.28} {1102.56 1907.52}} {
    set tile "g_bank\\\[$bank\\\].u_bank.u_tiles"
    place_macro -macro_name "$tile.g_wide\\\[0\\\].u_macro.g_512x64.u_sram" \
      -location [list [lindex $x 0] $y] -orientation $orientation
    place_macro -macro_name "$tile.g_16.u_macro.g_512x16.u_sram" \
      -location [list [lindex $x 1] $y] -orientation $orientation
  }
}

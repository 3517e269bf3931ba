# Match table macro placement

# Place way 0 below and way 1 above one logic band, every pin edge facing the band
set table_macro_x {40.32 845.28 1650.24}
foreach way {0 1} y {41.58 752.22} orientation {MX R0} {
  foreach tile {0 1 2} x $table_macro_x {
    place_macro -macro_name "g_way\\\[$way\\\].u_way_ram.u_tiles.g_wide\\\[$tile\\\].u_macro.g_512x64.u_sram" \
      -location [list $x $y] -orientation $orientation
  }
}

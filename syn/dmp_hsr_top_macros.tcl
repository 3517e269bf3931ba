# HSR/PRP engine macro placement

# Place tiles 0 to 2 below and 3 to 5 above one logic band, every pin edge facing the band
set table_macro_x {40.32 845.28 1650.24}
foreach tiles {{0 1 2} {3 4 5}} y {41.58 1149.12} orientation {MX R0} {
  foreach tile $tiles x $table_macro_x {
    place_macro -macro_name "u_dup_table.u_table_ram.u_tiles.g_wide\\\[$tile\\\].u_macro.g_1024x64.u_sram" \
      -location [list $x $y] -orientation $orientation
  }
}

# Full-size synthesis

set top dmp_top
set out build/synth
set libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set stdcell $libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set macros [lsort [glob $libs/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib]]

# Read the cells as black boxes and the design with the SRAM macros
foreach lib [concat $stdcell $macros] {
  yosys read_liberty -lib $lib
}
yosys read_slang -DDMP_SRAM_MACROS -f rtl/dmp.f -f rtl/dmp_sram_macros.f --top $top
yosys hierarchy -check -top $top

# Map to the standard cells at the slow corner
yosys synth -top $top -flatten
yosys dfflibmap -liberty $stdcell
# Buffer and size the mapped logic, because unbuffered fanout swamps the timing
set constraints [open $out/abc.constr w]
puts $constraints "set_driving_cell sg13g2_buf_4\nset_load 0.01"
close $constraints
set script "+strash;&get,-n;&fraig,-x;&put;scorr;dc2;dretime;strash;&get,-n;&dch,-f;&nf,{D};&put;"
append script "buffer,-c;topo;stime,-c;upsize,-c,{D};dnsize,-c,{D}"
yosys abc -D 12500 -liberty $stdcell -constr $out/abc.constr -script $script
yosys opt_clean -purge
yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
yosys setundef -zero
yosys opt_clean -purge
yosys check -assert -mapped

# Report area and write the netlist
set liberty_args [list -liberty $stdcell]
foreach lib $macros {
  lappend liberty_args -liberty $lib
}
yosys tee -q -o $out/area.rpt stat {*}$liberty_args
yosys tee -q -o $out/area_macros.rpt stat {*}$liberty_args t:RM_IHPSG13_*
yosys write_verilog -noattr -noexpr -nohex -nodec $out/$top.v

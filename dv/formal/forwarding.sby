[options]
mode prove
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang dmp_pkg.sv dmp_ram_1p.sv dmp_ram_2p.sv dmp_init_ctrl.sv dmp_state_rmw.sv dmp_forwarding_properties.sv --top dmp_forwarding_properties
prep -top dmp_forwarding_properties

[files]
../../rtl/dmp_pkg.sv
../../rtl/ram/dmp_ram_1p.sv
../../rtl/ram/dmp_ram_2p.sv
../../rtl/dmp_init_ctrl.sv
../../rtl/dmp_state_rmw.sv
dmp_forwarding_properties.sv

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang dmp_pkg.sv dmp_slot_scheduler.sv dmp_slot_properties.sv --top dmp_slot_properties
prep -top dmp_slot_properties

[files]
../../rtl/dmp_pkg.sv
../../rtl/dmp_slot_scheduler.sv
dmp_slot_properties.sv

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang dmp_hsr_pkg.sv dmp_hsr_scheduler.sv dmp_hsr_verdict_hold.sv dmp_hsr_verdict.sv dmp_hsr_slot_properties.sv --top dmp_hsr_slot_properties
prep -top dmp_hsr_slot_properties

[files]
../../rtl/hsr/dmp_hsr_pkg.sv
../../rtl/hsr/dmp_hsr_scheduler.sv
../../rtl/hsr/dmp_hsr_verdict_hold.sv
../../rtl/hsr/dmp_hsr_verdict.sv
dmp_hsr_slot_properties.sv

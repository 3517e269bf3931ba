[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang dmp_hsr_pkg.sv dmp_ram_1p.sv dmp_hsr_head_outcome.sv dmp_hsr_table_control.sv dmp_hsr_table_decide.sv dmp_hsr_dup_table.sv dmp_hsr_forwarding_properties.sv --top dmp_hsr_forwarding_properties
prep -top dmp_hsr_forwarding_properties

[files]
../../rtl/hsr/dmp_hsr_pkg.sv
../../rtl/ram/dmp_ram_1p.sv
../../rtl/hsr/dmp_hsr_head_outcome.sv
../../rtl/hsr/dmp_hsr_table_control.sv
../../rtl/hsr/dmp_hsr_table_decide.sv
../../rtl/hsr/dmp_hsr_dup_table.sv
dmp_hsr_forwarding_properties.sv

[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -f rtl/tc/dmp_tc.f dmp_tc_capture_properties.sv --top dmp_tc_capture_properties
prep -top dmp_tc_capture_properties

[files]
rtl ../../rtl
dmp_tc_capture_properties.sv

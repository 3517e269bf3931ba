[tasks]
count
framing
framing_busy
octets
octets_busy
bound
bound_busy

[options]
count: mode prove
~count: mode bmc
framing: depth 17
framing_busy: depth 40
octets: depth 14
octets_busy: depth 34
bound: depth 18
bound_busy: depth 40

[engines]
count: abc pdr
~count: abc bmc3

[script]
count: read_slang -DPROVE_COUNT -f rtl/tc/dmp_tc.f dmp_tc_corrector_properties.sv --top dmp_tc_corrector_properties
framing: read_slang -DPROVE_FRAMING -f rtl/tc/dmp_tc.f dmp_tc_corrector_properties.sv --top dmp_tc_corrector_properties
framing_busy: read_slang -DPROVE_FRAMING -DBUSY_INPUT -DREADY_MAC -f rtl/tc/dmp_tc.f dmp_tc_corrector_properties.sv --top dmp_tc_corrector_properties
octets: read_slang -DPROVE_OCTETS -f rtl/tc/dmp_tc.f dmp_tc_corrector_properties.sv --top dmp_tc_corrector_properties
octets_busy: read_slang -DPROVE_OCTETS -DBUSY_INPUT -DREADY_MAC -f rtl/tc/dmp_tc.f dmp_tc_corrector_properties.sv --top dmp_tc_corrector_properties
bound: read_slang -DPROVE_BOUND -f rtl/tc/dmp_tc.f dmp_tc_corrector_properties.sv --top dmp_tc_corrector_properties
bound_busy: read_slang -DPROVE_BOUND -DBUSY_INPUT -DREADY_MAC -f rtl/tc/dmp_tc.f dmp_tc_corrector_properties.sv --top dmp_tc_corrector_properties
prep -top dmp_tc_corrector_properties

[files]
rtl ../../rtl
dmp_tc_corrector_properties.sv

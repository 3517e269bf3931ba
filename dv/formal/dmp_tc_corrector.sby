[tasks]
count induction
context induction
framing induction
octets induction
bound bounded
bound_busy bounded

[options]
induction: mode prove
induction: depth 4
bounded: mode bmc
bound: depth 21
bound_busy: depth 40

[engines]
induction: smtbmc yices
bounded: abc bmc3

[script]
count: read_slang -DPROVE_COUNT -DLINE_INVARIANTS -f rtl/tc/dmp_tc.f dmp_tc_corrector_properties.sv --top dmp_tc_corrector_properties
context: read_slang -DPROVE_CONTEXT -DCONTEXT_INVARIANTS -DLINE_INVARIANTS -G MAX_BEATS=32 -f rtl/tc/dmp_tc.f dmp_tc_corrector_properties.sv --top dmp_tc_corrector_properties
framing: read_slang -DPROVE_FRAMING -DLINE_INVARIANTS -f rtl/tc/dmp_tc.f dmp_tc_corrector_properties.sv --top dmp_tc_corrector_properties
octets: read_slang -DPROVE_OCTETS -DOCTET_INVARIANTS -DLINE_INVARIANTS -f rtl/tc/dmp_tc.f dmp_tc_corrector_properties.sv --top dmp_tc_corrector_properties
bound: read_slang -DPROVE_BOUND -f rtl/tc/dmp_tc.f dmp_tc_corrector_properties.sv --top dmp_tc_corrector_properties
bound_busy: read_slang -DPROVE_BOUND -DBUSY_INPUT -DREADY_MAC -f rtl/tc/dmp_tc.f dmp_tc_corrector_properties.sv --top dmp_tc_corrector_properties
prep -top dmp_tc_corrector_properties

[files]
rtl ../../rtl
dmp_tc_corrector_properties.sv

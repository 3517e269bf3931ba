// HSR/PRP parser unit bench
--top-module hsr_parser_tb
--timescale 1ns/1ps
rtl/hsr/dmp_hsr_pkg.sv
rtl/hsr/dmp_hsr_parser.sv
dv/hsr/checkers/dmp_hsr_parser_checker.sv
dv/hsr/unit/parser/hsr_parser_ref_pkg.sv
dv/hsr/unit/parser/hsr_parser_gen_pkg.sv
dv/hsr/unit/parser/hsr_parser_tb.sv

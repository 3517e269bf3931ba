--top-module parser_tb
--timescale 1ns/1ps
rtl/dmp_pkg.sv
rtl/dmp_parser_walker.sv
rtl/dmp_frame_parser.sv
dv/checkers/dmp_frame_parser_checker.sv
dv/unit/parser/parser_ref_pkg.sv
dv/unit/parser/parser_gen_pkg.sv
dv/unit/parser/parser_tb.sv

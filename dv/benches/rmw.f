--top-module dmp_rmw_tb
rtl/dmp_pkg.sv
rtl/ram/dmp_ram_1p.sv
rtl/ram/dmp_ram_2p.sv
rtl/dmp_init_ctrl.sv
rtl/dmp_state_rmw.sv
dv/checkers/dmp_state_rmw_checker.sv
dv/unit/rmw/dmp_rmw_reference_pkg.sv
dv/unit/rmw/dmp_rmw_tb.sv

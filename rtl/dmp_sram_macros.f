rtl/ram/dmp_sram_tiles_1p.sv
rtl/ram/dmp_sram_tiles_2p.sv
rtl/ram/dmp_sram_macro_1p.sv
rtl/ram/dmp_sram_macro_2p.sv

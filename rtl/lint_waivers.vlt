`verilator_config

// The synchronizer output is the asynchronous reset of the core, so its flops
// feed reset pins by design
lint_off -rule SYNCASYNCNET -file "*dmp_reset_sync.sv"

// The PDK's SRAM simulation models are read only for the macro build and are
// not ours to change
lint_off -file "*/sg13g2_sram/verilog/*"

`verilator_config

// The synchronizer output is the asynchronous reset of the core, so its flops
// feed reset pins by design
lint_off -rule SYNCASYNCNET -file "*dmp_reset_sync.sv"

`verilator_config

// The synchronizer output is the asynchronous reset of the core, so its flops
// feed reset pins by design
lint_off -rule SYNCASYNCNET -file "*dmp_reset_sync.sv"

// The two-port macros are used with port A writing and port B reading, so the
// read data of port A is left open
lint_off -rule PINCONNECTEMPTY -file "*dmp_sram_macro_2p.sv"

// The top bits of the last macro tile are padding that is never written
lint_off -rule UNUSEDSIGNAL -file "*dmp_sram_tiles_*.sv" -match "*padded_read_data*"

// The PDK's SRAM simulation models are read only for the macro build and are
// not ours to change. Their timing checks are ignored by Verilator anyway.
lint_off -rule SPECIFYIGN
lint_off -rule UNUSEDSIGNAL -file "*RM_IHPSG13_*"
lint_off -rule UNUSEDPARAM -file "*RM_IHPSG13_*"
lint_off -rule BLKSEQ -file "*RM_IHPSG13_*"
lint_off -rule EOFNEWLINE -file "*RM_IHPSG13_*"
lint_off -rule WIDTHTRUNC -file "*RM_IHPSG13_*"

// The file waiver above misses one of the macro models, so its unused access
// and notifier signals are also waived by message
lint_off -rule UNUSEDSIGNAL -file "*" -match "*ACCESS'"
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'notifier'"

// The HSR/PRP initialization pass length is kept in the package for the
// testbench, while the table counts its own buckets
lint_off -rule UNUSEDPARAM -file "*dmp_hsr_pkg.sv" -match "*INIT_CYCLES*"

// Transparent-clock constants that only the testbench and checkers read: the
// stamp latency and the largest in-frame gap follow from the stamper's
// pipeline and arming count, and the corrector tells event types by range
lint_off -rule UNUSEDPARAM -file "*dmp_tc_pkg.sv" -match "*STAMP_LATENCY*"
lint_off -rule UNUSEDPARAM -file "*dmp_tc_pkg.sv" -match "*MAX_FRAME_GAP*"
lint_off -rule UNUSEDPARAM -file "*dmp_tc_pkg.sv" -match "*MSG_DELAY_REQ*"
lint_off -rule UNUSEDPARAM -file "*dmp_tc_pkg.sv" -match "*MSG_PDELAY_REQ*"

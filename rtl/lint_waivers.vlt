`verilator_config

// The synchronizer's own flops take the raw reset asynchronously and shift a
// constant, and their output is the reset of every other flop.
lint_off -rule SYNCASYNCNET -file "*/lib/cm_rst_sync.v"

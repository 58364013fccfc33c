`verilator_config

// The reset in "disable iff (!rst_ni)" of concurrent assertions is counted as
// a synchronous use. Every flop still resets asynchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

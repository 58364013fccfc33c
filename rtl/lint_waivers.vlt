`verilator_config

// The reset in "disable iff (!rst_ni)" of concurrent assertions is counted as
// a synchronous use. Every flop still resets asynchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// The package holds the full register and status vocabulary, which the
// register header check and the testbenches use even where no RTL unit does.
lint_off -rule UNUSEDPARAM -file "*rtl/hnv_pkg.sv"

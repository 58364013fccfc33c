`verilator_config

// The bench computes addresses, offsets and counts in 64 bits and lets
// SystemVerilog widen the 32-bit and field-sized operands it mixes in.
lint_off -rule WIDTHEXPAND -file "*dv/top/*"

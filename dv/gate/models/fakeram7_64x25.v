// Behavioral model of the fakeram7_64x25 macro (64 rows of 25 bits).
`include "hnv_gate_macro.vh"

`HNV_GATE_FAKERAM7(fakeram7_64x25, 64, 25)

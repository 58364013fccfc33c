// Behavioral model of the fakeram7_64x28 macro (64 rows of 28 bits).
`include "hnv_gate_macro.vh"

`HNV_GATE_FAKERAM7(fakeram7_64x28, 64, 28)

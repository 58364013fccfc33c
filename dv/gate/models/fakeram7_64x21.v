// Behavioral model of the fakeram7_64x21 macro (64 rows of 21 bits).
`include "hnv_gate_macro.vh"

`HNV_GATE_FAKERAM7(fakeram7_64x21, 64, 21)

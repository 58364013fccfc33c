// Behavioral model of the fakeram7_64x256 macro (64 rows of 256 bits).
`include "hnv_gate_macro.vh"

`HNV_GATE_FAKERAM7(fakeram7_64x256, 64, 256)

// Behavioral model of the fakeram7_256x34 macro (256 rows of 34 bits).
`include "hnv_gate_macro.vh"

`HNV_GATE_FAKERAM7(fakeram7_256x34, 256, 34)

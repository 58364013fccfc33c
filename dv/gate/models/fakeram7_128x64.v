// Behavioral model of the fakeram7_128x64 macro (128 rows of 64 bits).
`include "hnv_gate_macro.vh"

`HNV_GATE_FAKERAM7(fakeram7_128x64, 128, 64)

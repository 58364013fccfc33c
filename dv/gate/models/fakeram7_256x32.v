// Behavioral model of the fakeram7_256x32 macro (256 rows of 32 bits).
`include "hnv_gate_macro.vh"

`HNV_GATE_FAKERAM7(fakeram7_256x32, 256, 32)

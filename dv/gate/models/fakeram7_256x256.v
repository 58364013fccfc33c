// Behavioral model of the fakeram7_256x256 macro (256 rows of 256 bits).
`include "hnv_gate_macro.vh"

`HNV_GATE_FAKERAM7(fakeram7_256x256, 256, 256)

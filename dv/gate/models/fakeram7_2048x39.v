// Behavioral model of the fakeram7_2048x39 macro (2048 rows of 39 bits).
`include "hnv_gate_macro.vh"

`HNV_GATE_FAKERAM7(fakeram7_2048x39, 2048, 39)

// Behavioral model of the fakeregfile_64x64 macro (64 rows of 64 bits).
`include "hnv_gate_macro.vh"

`HNV_GATE_FAKEREGFILE(fakeregfile_64x64, 64, 64)

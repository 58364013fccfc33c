// Behavioral model of the fakeregfile_128x64 macro (128 rows of 64 bits).
`include "hnv_gate_macro.vh"

`HNV_GATE_FAKEREGFILE(fakeregfile_128x64, 128, 64)

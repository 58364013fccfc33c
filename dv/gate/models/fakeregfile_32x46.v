// Behavioral model of the fakeregfile_32x46 macro (32 rows of 46 bits).
`include "hnv_gate_macro.vh"

`HNV_GATE_FAKEREGFILE(fakeregfile_32x46, 32, 46)

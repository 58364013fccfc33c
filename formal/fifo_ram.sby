[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -G Ram=1 -G Depth=8 -G MaxWait=3 hnv_ram_pkg.sv hnv_ram_tile.sv hnv_ram_1r1w.sv hnv_fifo.sv hnv_fifo_ram.sv hnv_formal_fifo.sv --top hnv_formal_fifo
prep -top hnv_formal_fifo

[files]
../rtl/common/hnv_fifo.sv
../rtl/common/hnv_fifo_ram.sv
../rtl/common/hnv_ram_1r1w.sv
../rtl/common/hnv_ram_pkg.sv
../rtl/common/hnv_ram_tile.sv
hnv_formal_fifo.sv

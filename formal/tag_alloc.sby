[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS hnv_pkg.sv hnv_ram_pkg.sv hnv_ram_tile.sv hnv_ram_1r1w.sv hnv_fifo.sv hnv_fifo_ram.sv hnv_tag_alloc.sv hnv_formal_tag_alloc.sv --top hnv_formal_tag_alloc
prep -top hnv_formal_tag_alloc

[files]
../rtl/hnv_pkg.sv
../rtl/common/hnv_ram_pkg.sv
../rtl/common/hnv_ram_tile.sv
../rtl/common/hnv_ram_1r1w.sv
../rtl/common/hnv_fifo.sv
../rtl/common/hnv_fifo_ram.sv
../rtl/hnv_tag_alloc.sv
hnv_formal_tag_alloc.sv

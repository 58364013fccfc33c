[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS hnv_pkg.sv hnv_ram_pkg.sv hnv_ram_tile.sv hnv_ram_sp.sv hnv_fifo.sv hnv_desc_pool.sv fakeram7_64x28.sv hnv_formal_desc_pool.sv --top hnv_formal_desc_pool
prep -top hnv_formal_desc_pool

[files]
../rtl/hnv_pkg.sv
../rtl/common/hnv_ram_pkg.sv
../rtl/common/hnv_ram_tile.sv
../rtl/common/hnv_ram_sp.sv
../rtl/common/hnv_fifo.sv
../rtl/hnv_desc_pool.sv
fakeram7_64x28.sv
hnv_formal_desc_pool.sv

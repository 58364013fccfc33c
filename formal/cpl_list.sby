[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS hnv_pkg.sv hnv_ram_pkg.sv hnv_ram_tile.sv hnv_ram_1r1w.sv hnv_cpl_list.sv hnv_formal_cpl_list.sv --top hnv_formal_cpl_list
prep -top hnv_formal_cpl_list

[files]
../rtl/hnv_pkg.sv
../rtl/common/hnv_ram_pkg.sv
../rtl/common/hnv_ram_tile.sv
../rtl/common/hnv_ram_1r1w.sv
../rtl/hnv_cpl_list.sv
hnv_formal_cpl_list.sv

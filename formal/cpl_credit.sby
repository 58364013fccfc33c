[options]
mode bmc
depth 18

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS hnv_pkg.sv hnv_ram_pkg.sv hnv_ram_tile.sv hnv_ram_1r1w.sv hnv_fifo.sv hnv_rr_pick.sv hnv_cpl_list.sv hnv_cpl_engine.sv hnv_formal_cpl_credit.sv --top hnv_formal_cpl_credit
prep -top hnv_formal_cpl_credit

[files]
../rtl/hnv_pkg.sv
../rtl/common/hnv_ram_pkg.sv
../rtl/common/hnv_ram_tile.sv
../rtl/common/hnv_ram_1r1w.sv
../rtl/common/hnv_fifo.sv
../rtl/hnv_rr_pick.sv
../rtl/hnv_cpl_list.sv
../rtl/hnv_cpl_engine.sv
hnv_formal_cpl_credit.sv

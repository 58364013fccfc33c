[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS hnv_pkg.sv hnv_ram_pkg.sv hnv_ram_tile.sv hnv_ram_1r1w.sv hnv_fifo.sv hnv_rr_arb.sv hnv_ctx_update.sv hnv_formal_ctx_update.sv --top hnv_formal_ctx_update
prep -top hnv_formal_ctx_update

[files]
../rtl/hnv_pkg.sv
../rtl/common/hnv_ram_pkg.sv
../rtl/common/hnv_ram_tile.sv
../rtl/common/hnv_ram_1r1w.sv
../rtl/common/hnv_fifo.sv
../rtl/common/hnv_rr_arb.sv
../rtl/hnv_ctx_update.sv
hnv_formal_ctx_update.sv

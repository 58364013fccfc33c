[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -G N=5 hnv_rr_arb.sv hnv_formal_rr_arb.sv --top hnv_formal_rr_arb
prep -top hnv_formal_rr_arb

[files]
../rtl/common/hnv_rr_arb.sv
hnv_formal_rr_arb.sv

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -G Ram=0 -G Depth=4 -G MaxWait=0 hnv_fifo.sv hnv_formal_fifo.sv --top hnv_formal_fifo
prep -top hnv_formal_fifo

[files]
../rtl/common/hnv_fifo.sv
hnv_formal_fifo.sv

[tasks]
miter
fetch

[options]
mode prove

[engines]
miter: abc scorr -F 2; pdr
fetch: smtbmc bitwuzla

[script]
miter: read_slang -D FORMAL -D SYNTHESIS hnv_pkg.sv hnv_cq_credit.sv hnv_sq_arbiter.sv hnv_sq_arbiter_mutant.sv hnv_formal_sq_arbiter_mutant.sv --top hnv_formal_sq_arbiter_mutant
miter: prep -top hnv_formal_sq_arbiter_mutant
fetch: read_slang -D FORMAL -D SYNTHESIS hnv_pkg.sv hnv_ram_pkg.sv hnv_ram_tile.sv hnv_ram_sp.sv hnv_fifo.sv hnv_sqe_stage.sv hnv_sq_fetch.sv fakeram7_256x256.sv hnv_formal_sq_fetch_grant.sv --top hnv_formal_sq_fetch_grant
fetch: prep -top hnv_formal_sq_fetch_grant

[files]
../../rtl/hnv_pkg.sv
miter: ../../rtl/hnv_cq_credit.sv
miter: ../../rtl/hnv_sq_arbiter.sv
# written by scripts/mutants.py prove
miter: ../../build/mutants/prove/hnv_sq_arbiter_mutant.sv
miter: hnv_formal_sq_arbiter_mutant.sv
fetch: ../../rtl/common/hnv_ram_pkg.sv
fetch: ../../rtl/common/hnv_ram_tile.sv
fetch: ../../rtl/common/hnv_ram_sp.sv
fetch: ../../rtl/common/hnv_fifo.sv
fetch: ../../rtl/hnv_sqe_stage.sv
fetch: ../../rtl/hnv_sq_fetch.sv
fetch: ../fakeram7_256x256.sv
fetch: hnv_formal_sq_fetch_grant.sv

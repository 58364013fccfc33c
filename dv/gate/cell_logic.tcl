yosys -import

# INPUTS
# Each standard cell becomes the function of its Liberty entry. The macros
# stay instances, which the models of dv/gate/models then fill.
set libraries $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO INVBUF OA SIMPLE SEQ} {
  read_liberty -ignore_miss_func [glob $libraries/asap7sc7p5t_${group}_RVT_TT_nldm_*.lib*]
}
foreach library [glob $libraries/fakeram7_*.lib $libraries/fakeregfile_*.lib] {
  read_liberty -lib $library
}
read_verilog $::env(HNV_NETLIST)
hierarchy -check -top $::env(HNV_TOP)
tee -q -o $::env(HNV_LOGIC).cells.json stat -json

# CELLS TO LOGIC
# Only the cells are flattened, so every unit stays a module. opt_clean drops
# the aliases of buffer outputs and the unused IQNN flop that each Liberty
# flop entry also declares. No pass restructures the logic.
setattr -mod -set keep_hierarchy 1 hnv_*
flatten -noscopeinfo
opt_clean -purge
select -assert-none t:*_ASAP7_75t_R
tee -q -o $::env(HNV_LOGIC).logic.json stat -json
write_verilog -noattr $::env(HNV_LOGIC)

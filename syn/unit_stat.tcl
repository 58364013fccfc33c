yosys -import

# INPUTS
set libraries $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set blackboxes {}
foreach library [glob $libraries/fakeram7_*.lib $libraries/fakeregfile_*.lib] {
  read_liberty -lib $library
  lappend blackboxes --blackboxed-module [file rootname [file tail $library]]
}
yosys read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  {*}$blackboxes -f $::env(SYN_F) --top $::env(DESIGN_NAME)
hierarchy -check -top $::env(DESIGN_NAME)
source $::env(HNV_ROOT)/syn/keep_units.tcl

# GENERIC GATES
# Technology mapping with ABC is left out because it takes hours on the whole
# block. Flops are mapped to ASAP7 cells, so their count and area are exact.
synth -flatten -top $::env(DESIGN_NAME) -noabc
dfflibmap -liberty [glob $libraries/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
opt_clean -purge
tee -o $::env(HNV_STAT) stat -liberty [glob $libraries/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]

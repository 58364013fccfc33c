`verilator_config

// Keep each unit of the whole-block netlist a module of its own, so that
// Verilator inlines the cells of one unit at a time. Its inlining time grows
// faster than the cell count (4 s for 21,000 cells, 138 s for 104,000).
no_inline -module "hnv_*"

# UNIT BOUNDARIES
# Every unit instantiated directly in the top stays a module of its own, so the
# synthesis report gives cells and area per unit. Anything deeper is flattened
# into its unit.
setattr -mod -set keep_hierarchy 1 "hnv_*\$$::env(DESIGN_NAME).u_*"
setattr -mod -unset keep_hierarchy "hnv_*\$$::env(DESIGN_NAME).u_*.*"

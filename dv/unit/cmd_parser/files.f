rtl/hnv_pkg.sv
-f rtl/hnv_common.f
rtl/hnv_cmd_parser.sv
dv/unit/cmd_parser/tb_cmd_parser.sv

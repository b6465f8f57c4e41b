rtl/bfh_pkg.sv
rtl/common/bfh_skid.sv
rtl/units/bfh_rx_merge.sv
rtl/units/bfh_rx_flow.sv
rtl/units/bfh_rx_header.sv
rtl/units/bfh_rx_parse.sv
dv/unit/rx_parse/rx_parse_harness.sv
dv/unit/rx_parse/tb_rx_parse.sv

rtl/bfh_pkg.sv
rtl/units/bfh_retx_frame.sv
rtl/units/bfh_retx_if.sv
dv/unit/retx_if/tb_retx_if.sv

rtl/bfh_pkg.sv
rtl/common/bfh_skid.sv
rtl/units/bfh_deliver_split.sv
rtl/units/bfh_deliver_age.sv
rtl/units/bfh_deliver.sv
dv/unit/deliver/tb_deliver.sv

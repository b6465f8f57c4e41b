rtl/bfh_pkg.sv
rtl/common/bfh_fifo.sv
rtl/common/bfh_skid.sv
dv/unit/fifo/tb_fifo.sv

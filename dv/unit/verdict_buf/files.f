rtl/bfh_pkg.sv
rtl/common/bfh_fifo.sv
rtl/common/bfh_ram_1r1w.sv
rtl/units/bfh_verdict_report.sv
rtl/units/bfh_verdict_engine.sv
rtl/units/bfh_verdict_front.sv
rtl/units/bfh_verdict_buf.sv
dv/unit/verdict_buf/verdict_buf_harness.sv
dv/unit/verdict_buf/tb_verdict_buf.sv
formal/bfh_vbuf_props.sv
formal/bfh_vbuf_props_bind.sv

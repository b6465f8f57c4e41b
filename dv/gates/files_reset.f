-f rtl/common/macros/macros.f
dv/gates/tb_gates_reset.sv

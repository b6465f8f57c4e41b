-f rtl/bfh_top_enc.f
+incdir+dv/top
dv/top/tb_top_pkg.sv
dv/top/tb_mac.sv
dv/top/tb_server.sv
dv/top/tb_cover_rx.sv
dv/top/tb_cover.sv
dv/top/tb_top.sv
formal/bfh_select_props.sv
formal/bfh_select_props_bind.sv

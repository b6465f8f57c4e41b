-f rtl/common/macros/macros.f
+incdir+dv/top
dv/top/tb_top_pkg.sv
dv/top/tb_mac.sv
dv/top/tb_server.sv
dv/top/tb_cover_rx.sv
dv/top/tb_cover.sv
dv/top/tb_top.sv

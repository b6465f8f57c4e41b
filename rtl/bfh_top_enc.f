-f rtl/bfh_core.f
rtl/bfh_top_enc.sv

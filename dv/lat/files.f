-f dv/top/files.f
dv/lat/bfh_lat_line_probe.sv
dv/lat/bfh_lat_probe.sv

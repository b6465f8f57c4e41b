-f dv/top/files.f
dv/lat/bfh_lat_probe.sv

-f rtl/common/macros/macros.f
-f dv/top/files.f

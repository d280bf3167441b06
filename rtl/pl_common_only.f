rtl/pl_pkg.sv
-f rtl/common/files.f

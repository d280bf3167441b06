rtl/pl_pkg.sv
-f rtl/common/files.f
-f rtl/ingress/files.f
-f rtl/lane/files.f
-f rtl/output/files.f
-f rtl/control/files.f
rtl/pl_top.sv

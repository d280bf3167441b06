-f rtl/common/checkers.f
-f rtl/ingress/checkers.f
-f rtl/lane/checkers.f
-f rtl/output/checkers.f
-f rtl/control/checkers.f
rtl/checkers/pl_top_checker.sv
rtl/checkers/pl_top_binds.sv
rtl/checkers/pl_top_cover.sv
rtl/checkers/pl_top_cover_binds.sv

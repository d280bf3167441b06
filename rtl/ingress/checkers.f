rtl/ingress/checkers/pl_framer_checker.sv
rtl/ingress/checkers/pl_arbiter_checker.sv
rtl/ingress/checkers/pl_ingress_binds.sv
rtl/ingress/checkers/pl_ingress_cover.sv
rtl/ingress/checkers/pl_ingress_cover_binds.sv

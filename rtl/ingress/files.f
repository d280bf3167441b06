rtl/ingress/pl_ingress_pkg.sv
rtl/ingress/pl_arb_step_pkg.sv
rtl/ingress/pl_framer_queue.sv
rtl/ingress/pl_framer.sv
rtl/ingress/pl_arb_cancel_bucket.sv
rtl/ingress/pl_arb_request.sv
rtl/ingress/pl_arb_cx_stage.sv
rtl/ingress/pl_arb_sorter.sv
rtl/ingress/pl_arb_merger.sv
rtl/ingress/pl_arb_grant.sv
rtl/ingress/pl_arb_credits.sv
rtl/ingress/pl_arb_tags.sv
rtl/ingress/pl_arb_admission.sv
rtl/ingress/pl_arbiter.sv

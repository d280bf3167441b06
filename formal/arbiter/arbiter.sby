[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 14

[engines]
smtbmc yices

[script]
read_slang --top pl_arbiter_formal pl_pkg_reduced.sv pl_ingress_pkg.sv pl_arb_step_pkg.sv pl_fifo.sv pl_arb_cancel_bucket.sv pl_arb_request.sv pl_arb_cx_stage.sv pl_arb_sorter.sv pl_arb_merger.sv pl_arb_grant.sv pl_arb_credits.sv pl_arb_tags.sv pl_arb_admission.sv pl_arbiter.sv pl_arbiter_formal.sv
prep -top pl_arbiter_formal

[files]
formal/arbiter/pl_pkg_reduced.sv
rtl/ingress/pl_ingress_pkg.sv
rtl/ingress/pl_arb_step_pkg.sv
rtl/common/pl_fifo.sv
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
formal/arbiter/pl_arbiter_formal.sv

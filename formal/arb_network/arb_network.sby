[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top pl_arb_network_formal pl_pkg_reduced.sv pl_ingress_pkg.sv pl_arb_cx_stage.sv pl_arb_sorter.sv pl_arb_merger.sv pl_arb_network_formal.sv
prep -top pl_arb_network_formal

[files]
formal/arbiter/pl_pkg_reduced.sv
rtl/ingress/pl_ingress_pkg.sv
rtl/ingress/pl_arb_cx_stage.sv
rtl/ingress/pl_arb_sorter.sv
rtl/ingress/pl_arb_merger.sv
formal/arb_network/pl_arb_network_formal.sv

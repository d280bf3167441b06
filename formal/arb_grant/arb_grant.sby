[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top pl_arb_grant_formal pl_pkg.sv pl_ingress_pkg.sv pl_arb_grant.sv pl_arb_credits.sv pl_arb_grant_formal.sv
prep -top pl_arb_grant_formal

[files]
rtl/pl_pkg.sv
rtl/ingress/pl_ingress_pkg.sv
rtl/ingress/pl_arb_grant.sv
rtl/ingress/pl_arb_credits.sv
formal/arb_grant/pl_arb_grant_formal.sv

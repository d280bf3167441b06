[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top pl_kill_reset_formal pl_pkg.sv pl_control_pkg.sv pl_kill_reset.sv pl_kill_reset_formal.sv
prep -top pl_kill_reset_formal

[files]
rtl/pl_pkg.sv
rtl/control/pl_control_pkg.sv
rtl/control/pl_kill_reset.sv
dv/control/formal/pl_kill_reset_formal.sv

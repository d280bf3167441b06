[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang --top pl_kill_formal pl_pkg.sv pl_control_pkg.sv pl_fifo.sv pl_ram_1rw.sv pl_kill_reset.sv pl_kill_ring.sv pl_kill_walk.sv pl_kill.sv pl_kill_formal.sv
prep -top pl_kill_formal

[files]
rtl/pl_pkg.sv
rtl/control/pl_control_pkg.sv
rtl/common/pl_fifo.sv
rtl/common/pl_ram_1rw.sv
rtl/control/pl_kill_reset.sv
rtl/control/pl_kill_ring.sv
rtl/control/pl_kill_walk.sv
rtl/control/pl_kill.sv
formal/kill/pl_kill_formal.sv

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top pl_wheel_formal pl_pkg.sv pl_ram_1r1w.sv pl_ack_wheel_ram.sv pl_ack_wheel_lap.sv pl_ack_wheel_engine.sv pl_wheel_formal.sv
prep -top pl_wheel_formal

[files]
rtl/pl_pkg.sv
rtl/common/pl_ram_1r1w.sv
rtl/lane/pl_ack_wheel_ram.sv
rtl/lane/pl_ack_wheel_lap.sv
rtl/lane/pl_ack_wheel_engine.sv
formal/wheel/pl_wheel_formal.sv

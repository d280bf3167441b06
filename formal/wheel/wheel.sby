[tasks]
prove
prove_8
cover

[options]
prove: mode prove
prove: depth 4
prove_8: mode prove
prove_8: depth 4
cover: mode cover
cover: depth 14

[engines]
prove: smtbmc bitwuzla
prove_8: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --top pl_wheel_formal pl_pkg.sv pl_ram_1r1w.sv pl_ack_wheel_ram.sv pl_ack_wheel_lap.sv pl_ack_wheel_engine.sv pl_wheel_formal.sv
cover: read_slang --top pl_wheel_formal pl_pkg.sv pl_ram_1r1w.sv pl_ack_wheel_ram.sv pl_ack_wheel_lap.sv pl_ack_wheel_engine.sv pl_wheel_formal.sv
prove_8: read_slang --top pl_wheel_formal -G TIMER_W=3 -G BUCKET_W=2 -G DUE_W=6 -G LAG_MAX=2 -G AHEAD_MAX=8 -G BEHIND_MAX=1 -G STATE_BANKS=2 pl_pkg.sv pl_ram_1r1w.sv pl_ack_wheel_ram.sv pl_ack_wheel_lap.sv pl_ack_wheel_engine.sv pl_wheel_formal.sv
prep -top pl_wheel_formal

[files]
rtl/pl_pkg.sv
rtl/common/pl_ram_1r1w.sv
rtl/lane/pl_ack_wheel_ram.sv
rtl/lane/pl_ack_wheel_lap.sv
rtl/lane/pl_ack_wheel_engine.sv
formal/wheel/pl_wheel_formal.sv

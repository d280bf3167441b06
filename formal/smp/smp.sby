[tasks]
prove_2
cover_2
prove_3
cover_3

[options]
prove_2: mode prove
prove_2: depth 2
cover_2: mode cover
cover_2: depth 10
prove_3: mode prove
prove_3: depth 2
cover_3: mode cover
cover_3: depth 10

[engines]
smtbmc bitwuzla

[script]
prove_2: read_slang --top pl_smp_formal -G SMP_LEVELS=2 pl_pkg.sv pl_lane_pkg.sv pl_smp_update.sv pl_smp_check.sv pl_smp_formal.sv
cover_2: read_slang --top pl_smp_formal -G SMP_LEVELS=2 pl_pkg.sv pl_lane_pkg.sv pl_smp_update.sv pl_smp_check.sv pl_smp_formal.sv
prove_3: read_slang --top pl_smp_formal -G SMP_LEVELS=3 pl_pkg.sv pl_lane_pkg.sv pl_smp_update.sv pl_smp_check.sv pl_smp_formal.sv
cover_3: read_slang --top pl_smp_formal -G SMP_LEVELS=3 pl_pkg.sv pl_lane_pkg.sv pl_smp_update.sv pl_smp_check.sv pl_smp_formal.sv
prep -top pl_smp_formal

[files]
rtl/pl_pkg.sv
rtl/lane/pl_lane_pkg.sv
rtl/lane/pl_smp_update.sv
rtl/lane/pl_smp_check.sv
formal/smp/pl_smp_formal.sv

[tasks]
step_247
prove_247
step_218
prove_218
step_23
prove_23
cover
cover_step

[options]
step_247: mode bmc
step_247: depth 1
prove_247: mode bmc
prove_247: depth 1
step_218: mode bmc
step_218: depth 1
prove_218: mode bmc
prove_218: depth 1
step_23: mode bmc
step_23: depth 1
prove_23: mode bmc
prove_23: depth 1
cover: mode cover
cover: depth 1
cover_step: mode cover
cover_step: depth 1

[engines]
smtbmc bitwuzla

[script]
step_247: read_slang --top pl_secded_formal_step -G DATA_W=247 pl_secded_pkg.sv pl_secded_dec.sv pl_secded_formal_step.sv
step_218: read_slang --top pl_secded_formal_step -G DATA_W=218 pl_secded_pkg.sv pl_secded_dec.sv pl_secded_formal_step.sv
step_23: read_slang --top pl_secded_formal_step -G DATA_W=23 pl_secded_pkg.sv pl_secded_dec.sv pl_secded_formal_step.sv
cover_step: read_slang --top pl_secded_formal_step -G DATA_W=247 pl_secded_pkg.sv pl_secded_dec.sv pl_secded_formal_step.sv
step_247: prep -top pl_secded_formal_step
step_218: prep -top pl_secded_formal_step
step_23: prep -top pl_secded_formal_step
cover_step: prep -top pl_secded_formal_step
prove_247: read_slang --top pl_secded_formal -G DATA_W=247 pl_secded_pkg.sv pl_secded_enc.sv pl_secded_dec.sv pl_secded_formal.sv
prove_218: read_slang --top pl_secded_formal -G DATA_W=218 pl_secded_pkg.sv pl_secded_enc.sv pl_secded_dec.sv pl_secded_formal.sv
prove_23: read_slang --top pl_secded_formal -G DATA_W=23 pl_secded_pkg.sv pl_secded_enc.sv pl_secded_dec.sv pl_secded_formal.sv
cover: read_slang --top pl_secded_formal -G DATA_W=247 pl_secded_pkg.sv pl_secded_enc.sv pl_secded_dec.sv pl_secded_formal.sv
prove_247: prep -top pl_secded_formal
prove_218: prep -top pl_secded_formal
prove_23: prep -top pl_secded_formal
cover: prep -top pl_secded_formal

[files]
rtl/common/pl_secded_pkg.sv
rtl/common/pl_secded_enc.sv
rtl/common/pl_secded_dec.sv
formal/secded/pl_secded_formal.sv
formal/secded/pl_secded_formal_step.sv

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top pl_pair_sequencer_formal pl_pkg.sv pl_lane_pkg.sv pl_scrubber.sv pl_pair_sequencer.sv pl_pair_sequencer_formal.sv
prep -top pl_pair_sequencer_formal

[files]
rtl/pl_pkg.sv
rtl/lane/pl_lane_pkg.sv
rtl/lane/pl_scrubber.sv
rtl/lane/pl_pair_sequencer.sv
formal/pair_sequencer/pl_pair_sequencer_formal.sv

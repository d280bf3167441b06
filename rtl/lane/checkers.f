rtl/lane/checkers/pl_lane_checker.sv
rtl/lane/checkers/pl_lane_sequencer_checker.sv
rtl/lane/checkers/pl_lane_walk_checker.sv
rtl/lane/checkers/pl_order_table_checker.sv
rtl/lane/checkers/pl_exposure_checker.sv
rtl/lane/checkers/pl_rate_limiter_checker.sv
rtl/lane/checkers/pl_lane_binds.sv
rtl/lane/checkers/pl_ack_wheel_checker.sv
rtl/lane/checkers/pl_deadline_slot_checker.sv
rtl/lane/checkers/pl_ack_wheel_binds.sv
rtl/lane/checkers/pl_deadline_slot_binds.sv
rtl/lane/checkers/pl_lane_cover.sv
rtl/lane/checkers/pl_lane_cover_binds.sv
rtl/lane/checkers/pl_smp_checker.sv
rtl/lane/checkers/pl_smp_binds.sv
rtl/lane/checkers/pl_smp_cover.sv
rtl/lane/checkers/pl_smp_cover_binds.sv

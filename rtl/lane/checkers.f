rtl/lane/checkers/pl_secded_model.sv
rtl/lane/checkers/pl_lane_checker.sv
rtl/lane/checkers/pl_lane_core_checker.sv
rtl/lane/checkers/pl_static_check_checker.sv
rtl/lane/checkers/pl_lane_pair_checker.sv
rtl/lane/checkers/pl_pair_sequencer_checker.sv
rtl/lane/checkers/pl_lane_walk_checker.sv
rtl/lane/checkers/pl_order_table_checker.sv
rtl/lane/checkers/pl_exposure_checker.sv
rtl/lane/checkers/pl_exposure_ecc_checker.sv
rtl/lane/checkers/pl_lane_shared_checker.sv
rtl/lane/checkers/pl_lane_shared_cover.sv
rtl/lane/checkers/pl_lane_binds.sv
rtl/lane/checkers/pl_pair_sequencer_binds.sv
rtl/lane/checkers/pl_lane_shared_binds.sv
rtl/lane/checkers/pl_ack_wheel_checker.sv
rtl/lane/checkers/pl_ack_wheel_binds.sv
rtl/lane/checkers/pl_lane_cover.sv
rtl/lane/checkers/pl_lane_pair_cover.sv
rtl/lane/checkers/pl_lane_mem_cover.sv
rtl/lane/checkers/pl_lane_cover_binds.sv
rtl/lane/checkers/pl_smp_checker.sv
rtl/lane/checkers/pl_smp_binds.sv
rtl/lane/checkers/pl_smp_cover.sv
rtl/lane/checkers/pl_smp_cover_binds.sv

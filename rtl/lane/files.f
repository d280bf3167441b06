rtl/lane/pl_lane_pkg.sv
rtl/lane/pl_dropcopy_ingest.sv
rtl/lane/pl_refprice_feed.sv
rtl/lane/pl_symbol_table.sv
rtl/lane/pl_scrubber.sv
rtl/lane/pl_pair_sequencer.sv
rtl/lane/pl_static_check.sv
rtl/lane/pl_lane_inject.sv
rtl/lane/pl_order_entry_ram.sv
rtl/lane/pl_order_table.sv
rtl/lane/pl_order_match.sv
rtl/lane/pl_exposure_slot_ram.sv
rtl/lane/pl_exposure.sv
rtl/lane/pl_rate_limiter.sv
rtl/lane/pl_lane_shared.sv
rtl/lane/pl_lane_decision.sv
rtl/lane/pl_lane_output.sv
rtl/lane/pl_lane_walk.sv
rtl/lane/pl_ack_wheel_ram.sv
rtl/lane/pl_ack_wheel_start_queue.sv
rtl/lane/pl_ack_wheel_lap.sv
rtl/lane/pl_ack_wheel_engine.sv
rtl/lane/pl_ack_wheel.sv
rtl/lane/pl_ack_wheel_pair.sv
rtl/lane/pl_smp_update.sv
rtl/lane/pl_smp_check.sv
rtl/lane/pl_smp.sv
rtl/lane/pl_lane_memory.sv
rtl/lane/pl_lane_commit.sv
rtl/lane/pl_lane_core.sv
rtl/lane/pl_lane.sv

rtl/control/checkers/pl_kill_checker.sv
rtl/control/checkers/pl_kill_walk_checker.sv
rtl/control/checkers/pl_kill_reset_checker.sv
rtl/control/checkers/pl_kill_ring_checker.sv
rtl/control/checkers/pl_regfile_checker.sv
rtl/control/checkers/pl_mem_status_checker.sv
rtl/control/checkers/pl_watchdog_checker.sv
rtl/control/checkers/pl_control_binds.sv
rtl/control/checkers/pl_control_cover.sv
rtl/control/checkers/pl_control_cover_binds.sv

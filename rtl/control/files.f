rtl/control/pl_control_pkg.sv
rtl/control/pl_kill_reset.sv
rtl/control/pl_kill_ring.sv
rtl/control/pl_kill_walk.sv
rtl/control/pl_kill.sv
rtl/control/pl_watchdog.sv
rtl/control/pl_stats.sv
rtl/control/pl_axil_slave.sv
rtl/control/pl_reg_config.sv
rtl/control/pl_reg_table.sv
rtl/control/pl_reg_read.sv
rtl/control/pl_mem_status.sv
rtl/control/pl_regfile.sv

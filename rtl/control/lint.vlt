`verilator_config

// The address decoder ignores the byte lane bits, and the access helpers read only the register group.
lint_off -rule UNUSEDSIGNAL -file "*rtl/control/pl_control_pkg.sv"

// The configuration struct carries every unit's settings, and these modules read only their own.
lint_off -rule UNUSEDSIGNAL -file "*rtl/control/pl_kill.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/control/pl_watchdog.sv" -match "*'cfg'*"

// EPOCH is write-only, so the read multiplexer returns every configuration field but the epoch.
lint_off -rule UNUSEDSIGNAL -file "*rtl/control/pl_reg_read.sv" -match "*'cfg'*"

// AXI protection attributes are accepted and ignored, as every register is open to both ports.
lint_off -rule UNUSEDSIGNAL -file "*rtl/control/pl_axil_slave.sv" -match "*prot'*"

// Configuration writes never reach a tenant window, so the tenant field is not read here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/control/pl_reg_config.sv" -match "*'write_decode'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/control/pl_mem_status.sv" -match "*'write_decode'*"

// The ring decides a loss from the queue's full flag, so its occupancy count is left unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/control/pl_kill_ring.sv" -match "*'batch_count'*"

// Statistics words are aligned, so the byte lane bits of the address are not decoded.
lint_off -rule UNUSEDSIGNAL -file "*rtl/control/pl_stats.sv" -match "*'reg_stats_addr'*"

// The kill controller bench clears the whole configuration struct, which is wider than the replication limit.
lint_off -rule WIDTHCONCAT -file "*dv/control/pl_kill_tb.sv"

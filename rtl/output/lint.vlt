`verilator_config

// FIFO occupancy and full outputs are left open where credits guarantee space
lint_off -rule PINCONNECTEMPTY -file "*rtl/output/*.sv"

// Only the low time-of-day word stamps KILLED responses
lint_off -rule UNUSEDSIGNAL -file "*rtl/output/pl_egress.sv" -match "*'tod'*"

// Only the echo timeout is taken from the configuration
lint_off -rule UNUSEDSIGNAL -file "*rtl/output/pl_echo.sv" -match "*'cfg'*"

// Each report reads only the entry fields it carries
lint_off -rule UNUSEDSIGNAL -file "*rtl/output/pl_egress_session.sv" -match "*'rsp_body'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/output/pl_egress_session.sv" -match "*'unwind_body'*"

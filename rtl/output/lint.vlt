`verilator_config

// The ack and KILLED queues of a session are pushed only when not full, so their counts go unused
lint_off -rule PINCONNECTEMPTY -file "*rtl/output/pl_egress_session.sv" -match "*'count'"

// A response port's queue holds one entry per response credit, so it never fills
lint_off -rule PINCONNECTEMPTY -file "*rtl/output/pl_response_port.sv" -match "*'full'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/output/pl_response_port.sv" -match "*'count'"

// Only the low time-of-day word stamps KILLED responses
lint_off -rule UNUSEDSIGNAL -file "*rtl/output/pl_egress.sv" -match "*'tod'*"

// Only the echo timeout is taken from the configuration
lint_off -rule UNUSEDSIGNAL -file "*rtl/output/pl_echo.sv" -match "*'cfg'*"

// Each report reads only the entry fields it carries
lint_off -rule UNUSEDSIGNAL -file "*rtl/output/pl_egress_session.sv" -match "*'rsp_body'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/output/pl_egress_session.sv" -match "*'unwind_body'*"

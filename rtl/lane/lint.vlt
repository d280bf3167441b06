`verilator_config

// Configuration, messages, table commands and order entries travel as whole packed
// structs; each lane unit reads only the fields it checks.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/*.sv" -match "*Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/*.sv" -match "*Bits of function variable are not used*"

// Lane stages use only some of the shared widths and caps in the lane package.
lint_off -rule UNUSEDPARAM -file "*rtl/lane/pl_lane_pkg.sv"

// The gate-cancel grant serves the mass-cancel walk, which this lane does not contain yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane.sv" -match "*arb_lane_gate_grant*"

// The handle scoreboard in the order table checker holds one bit per handle.
lint_off -rule WIDTHCONCAT -file "*rtl/lane/checkers/pl_order_table_checker.sv"

`verilator_config

// The configuration travels as one packed struct, and each lane unit reads only its own settings.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_exposure.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_decision.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_order_table.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_rate_limiter.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_static_check.sv" -match "*'cfg'*"

// Operations, messages, records, commands, unwinds and entries travel as whole packed structs,
// and each stage or helper reads only the fields it checks.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_exposure.sv" -match "*'request_s7_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_exposure.sv" -match "*'request'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_exposure.sv" -match "*'entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane.sv" -match "*'symbol_command_s0'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_core.sv" -match "*'command_s3'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_core.sv" -match "*'msg_s1'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_core.sv" -match "*'command_s2'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_commit.sv" -match "*'msg_s6'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_decision.sv" -match "*'lane_op_s6'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_decision.sv" -match "*'lane_before_s6'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_decision.sv" -match "*'msg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_decision.sv" -match "*'record'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_decision.sv" -match "*'command'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_output.sv" -match "*'lane_op_s7'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_output.sv" -match "*'command_s7'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_walk.sv" -match "*'lane_walk_entry_s2'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_order_match.sv" -match "*'op_s3_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_order_match.sv" -match "*'msg_s3'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_order_match.sv" -match "*'record_s3'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_order_match.sv" -match "*'command_s3'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_order_match.sv" -match "*'msg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_order_match.sv" -match "*'record'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_order_match.sv" -match "*'unwind'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_order_match.sv" -match "*'command'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_refprice_feed.sv" -match "*'record_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_memory.sv" -match "*'lane_mem_op_s2'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_memory.sv" -match "*'msg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_memory.sv" -match "*'record'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_memory.sv" -match "*'command'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_memory.sv" -match "*'token'*"

// The status of a free-list word travels whole; its uncorrectable bit reaches the events through
// the drop, which the decision makes from it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_memory.sv" -match "*'ord_mem_free_status_s6'*"

// A repair writes the order table layout, whose unnamed bits are ignored, and its refusal reads
// only the state, request and cancel fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_pkg.sv" -match "*'data'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_pkg.sv" -match "*'entry'*"

// Response stamps take the low 32 bits of the time of day.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_commit.sv" -match "*'tod'*"

// The lane of a handle or slot is its lowest bit.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_lane_pkg.sv" -match "*'index'*"

// The room difference, not the top bit of a refill sum, decides when a bucket is capped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_rate_limiter.sv" -match "*'refill'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_rate_limiter.sv" -match "*'refill_less_token'*"

// The collar band is the product divided by 65536, so the low 16 bits are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_static_check.sv" -match "*'band_product_s4'*"

// Stage 5 carries the account along with the prices, but only stage 4 reads it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_static_check.sv" -match "*'carry_s5_q'*"

// The wheel keeps due times in whole ticks, so the low bits of the due cycle are dropped, and
// its linked-bit helpers each take one part of a timer number.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_ack_wheel*.sv" -match "*Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_ack_wheel*.sv" -match "*Bits of function variable are not used*"

// The handle scoreboard in the order table checker holds one bit per handle.
lint_off -rule WIDTHCONCAT -file "*rtl/lane/checkers/pl_order_table_checker.sv"

// The self-match check takes the checked operation's whole update, of which it reads the
// side, the insert flag and the price.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/pl_smp_check.sv" -match "*'update'*"

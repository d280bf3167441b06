rtl/output/checkers/pl_egress_session_checker.sv
rtl/output/checkers/pl_egress_checker.sv
rtl/output/checkers/pl_response_checker.sv
rtl/output/checkers/pl_response_mux_checker.sv
rtl/output/checkers/pl_echo_checker.sv
rtl/output/checkers/pl_output_binds.sv
rtl/output/checkers/pl_output_cover.sv
rtl/output/checkers/pl_egress_cover.sv
rtl/output/checkers/pl_output_cover_binds.sv

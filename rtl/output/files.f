rtl/output/pl_egress_scope.sv
rtl/output/pl_egress_session.sv
rtl/output/pl_egress.sv
rtl/output/pl_response_port.sv
rtl/output/pl_response.sv
rtl/output/pl_echo_session.sv
rtl/output/pl_echo.sv

rtl/common/checkers/pl_fifo_checker.sv
rtl/common/checkers/pl_axis_checker.sv
rtl/common/checkers/pl_axil_checker.sv
rtl/common/checkers/pl_secded_enc_checker.sv
rtl/common/checkers/pl_secded_dec_checker.sv
rtl/common/checkers/pl_common_binds.sv

rtl/common/pl_ram_1r1w_banked.sv
rtl/common/pl_ram_1rw_banked.sv

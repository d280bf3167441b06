rtl/common/pl_secded_pkg.sv
rtl/common/pl_reset_sync.sv
rtl/common/pl_fifo.sv
rtl/common/pl_skid.sv
rtl/common/pl_crc32_64.sv
rtl/common/pl_ram_1r1w.sv
rtl/common/pl_ram_1rw.sv
rtl/common/pl_secded_enc.sv
rtl/common/pl_secded_dec.sv
rtl/common/pl_secded_enc_timing.sv
rtl/common/pl_secded_dec_timing.sv

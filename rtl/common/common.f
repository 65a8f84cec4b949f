rtl/common/pb_secded_pkg.sv
rtl/common/pb_ram_pkg.sv
rtl/common/pb_fifo.sv
rtl/common/pb_reset_reg.sv
rtl/common/pb_rr_arb.sv
rtl/common/pb_lru.sv
rtl/common/pb_secded_enc.sv
rtl/common/pb_secded_dec.sv
rtl/common/pb_ram_rows.sv
rtl/common/pb_ram_held.sv
rtl/common/pb_ram_1p.sv
rtl/common/pb_ram_1r1w.sv
